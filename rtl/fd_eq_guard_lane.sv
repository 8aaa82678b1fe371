// Guard products of one lane
module fd_eq_guard_lane
  import fd_pkg::*;
  import fd_equalizer_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       in_valid,
    input  red_t                                       in_x,
    input  red_t [   GUARD_LAGS-1:0]                   in_y,
    output logic [GUARD_COLUMNS-1:0][GUARD_TERM_W-1:0] out_term
);

  // Local widths
  localparam int PROD_W = 2 * RED_W;
  typedef logic signed [PROD_W-1:0] product_t;

  // Real products and squares
  product_t [GUARD_LAGS-1:0] product_rr_q1;
  product_t [GUARD_LAGS-1:0] product_ii_q1;
  product_t [GUARD_LAGS-1:0] product_ir_q1;
  product_t [GUARD_LAGS-1:0] product_ri_q1;
  product_t [3:0] square_q1;
  logic valid_q1;

  // Products register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int lag = 0; lag < GUARD_LAGS; lag++) begin
        product_rr_q1[lag] <= PROD_W'(in_x.re) * PROD_W'(in_y[lag].re);
        product_ii_q1[lag] <= PROD_W'(in_x.im) * PROD_W'(in_y[lag].im);
        product_ir_q1[lag] <= PROD_W'(in_x.im) * PROD_W'(in_y[lag].re);
        product_ri_q1[lag] <= PROD_W'(in_x.re) * PROD_W'(in_y[lag].im);
      end
      square_q1[0] <= PROD_W'(in_x.re) * PROD_W'(in_x.re);
      square_q1[1] <= PROD_W'(in_x.im) * PROD_W'(in_x.im);
      square_q1[2] <= PROD_W'(in_y[GUARD_LAG].re) * PROD_W'(in_y[GUARD_LAG].re);
      square_q1[3] <= PROD_W'(in_y[GUARD_LAG].im) * PROD_W'(in_y[GUARD_LAG].im);
    end
  end

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= in_valid;
    end
  end

  // Conjugate add and powers
  always_ff @(posedge clk) begin
    if (valid_q1) begin
      for (int lag = 0; lag < GUARD_LAGS; lag++) begin
        out_term[2*lag]   <= GUARD_TERM_W'(product_rr_q1[lag]) + GUARD_TERM_W'(product_ii_q1[lag]);
        out_term[2*lag+1] <= GUARD_TERM_W'(product_ir_q1[lag]) - GUARD_TERM_W'(product_ri_q1[lag]);
      end
      out_term[GUARD_POWER_X] <= GUARD_TERM_W'(square_q1[0]) + GUARD_TERM_W'(square_q1[1]);
      out_term[GUARD_POWER_Y] <= GUARD_TERM_W'(square_q1[2]) + GUARD_TERM_W'(square_q1[3]);
    end
  end

endmodule
