// Deliberate test bug M16: the tap sum and rounding of fd_fe_deskew (gold)
module cone (
    input  logic [3:0][21:0] product_in,
    output logic [12:0] sample
);
  localparam int PRODUCT_W = 22;
  localparam int SUM_W = PRODUCT_W + 2;
  localparam int ROUND_SHIFT = 8;
  localparam int SAMPLE_W = 13;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  product_t [3:0] product_q;
  assign product_q = product_in;
  assign sample = SAMPLE_W'((sum_t'(product_q[0]) + sum_t'(product_q[1])
      + sum_t'(product_q[2]) + sum_t'(product_q[3])
      + (sum_t'(1) <<< (ROUND_SHIFT - 1))) >>> ROUND_SHIFT);
endmodule
