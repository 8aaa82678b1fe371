// One tap of an equalizer lane: the four filters' complex products of the
// tap's two samples. Each product has its own stage and the complex add takes
// the next, so the lane's adder tree sees registered terms.
module fd_eq_lane_tap
  import fd_pkg::*;
  import fd_equalizer_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   in_valid,
    input  cplx_t                                  in_x,
    input  cplx_t                                  in_y,
    input  coef_t [FILTERS-1:0]                    in_coef,
    output logic  [FILTERS-1:0][FILTER_TERM_W-1:0] out_term_re,
    output logic  [FILTERS-1:0][FILTER_TERM_W-1:0] out_term_im
);

  // Local widths
  localparam int PROD_W = COEF_W + DATA_W;
  typedef logic signed [PROD_W-1:0] product_t;

  // Samples under the tap
  cplx_t [FILTERS-1:0] sample;

  assign sample[FILTER_XX] = in_x;
  assign sample[FILTER_XY] = in_y;
  assign sample[FILTER_YX] = in_x;
  assign sample[FILTER_YY] = in_y;

  // Real products
  product_t [FILTERS-1:0] product_rr_q1;
  product_t [FILTERS-1:0] product_ii_q1;
  product_t [FILTERS-1:0] product_ri_q1;
  product_t [FILTERS-1:0] product_ir_q1;
  logic valid_q1;

  // Products register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int filter = 0; filter < FILTERS; filter++) begin
        product_rr_q1[filter] <= PROD_W'(in_coef[filter].re) * PROD_W'(sample[filter].re);
        product_ii_q1[filter] <= PROD_W'(in_coef[filter].im) * PROD_W'(sample[filter].im);
        product_ri_q1[filter] <= PROD_W'(in_coef[filter].re) * PROD_W'(sample[filter].im);
        product_ir_q1[filter] <= PROD_W'(in_coef[filter].im) * PROD_W'(sample[filter].re);
      end
    end
  end

  // Stage valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= in_valid;
    end
  end

  // Terms register
  always_ff @(posedge clk) begin
    if (valid_q1) begin
      for (int filter = 0; filter < FILTERS; filter++) begin
        out_term_re[filter] <= FILTER_TERM_W'(product_rr_q1[filter])
            - FILTER_TERM_W'(product_ii_q1[filter]);
        out_term_im[filter] <= FILTER_TERM_W'(product_ri_q1[filter])
            + FILTER_TERM_W'(product_ir_q1[filter]);
      end
    end
  end

endmodule
