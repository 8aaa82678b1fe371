// Gradient products of one tap in one lane: the lane's error times the
// conjugate reduced sample under the tap, for each of the four filters. Each
// product has its own stage and the conjugate complex add takes the next.
module fd_eq_gradient_tap
  import fd_pkg::*;
  import fd_equalizer_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                in_valid,
    input  err_t                                in_error_x,
    input  err_t                                in_error_y,
    input  red_t                                in_sample_x,
    input  red_t                                in_sample_y,
    output logic [FILTERS-1:0][GRAD_TERM_W-1:0] out_term_re,
    output logic [FILTERS-1:0][GRAD_TERM_W-1:0] out_term_im
);

  localparam int PROD_W = ERR_W + RED_W;
  typedef logic signed [PROD_W-1:0] product_t;

  // Errors and samples
  err_t [FILTERS-1:0] error;
  red_t [FILTERS-1:0] sample;

  assign error[FILTER_XX]  = in_error_x;
  assign error[FILTER_XY]  = in_error_x;
  assign error[FILTER_YX]  = in_error_y;
  assign error[FILTER_YY]  = in_error_y;
  assign sample[FILTER_XX] = in_sample_x;
  assign sample[FILTER_XY] = in_sample_y;
  assign sample[FILTER_YX] = in_sample_x;
  assign sample[FILTER_YY] = in_sample_y;

  // Real products
  product_t [FILTERS-1:0] product_rr_q1;
  product_t [FILTERS-1:0] product_ii_q1;
  product_t [FILTERS-1:0] product_ir_q1;
  product_t [FILTERS-1:0] product_ri_q1;
  logic valid_q1;

  // Products register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int filter = 0; filter < FILTERS; filter++) begin
        product_rr_q1[filter] <= PROD_W'(error[filter].re) * PROD_W'(sample[filter].re);
        product_ii_q1[filter] <= PROD_W'(error[filter].im) * PROD_W'(sample[filter].im);
        product_ir_q1[filter] <= PROD_W'(error[filter].im) * PROD_W'(sample[filter].re);
        product_ri_q1[filter] <= PROD_W'(error[filter].re) * PROD_W'(sample[filter].im);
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

  // Conjugate complex add
  always_ff @(posedge clk) begin
    if (valid_q1) begin
      for (int filter = 0; filter < FILTERS; filter++) begin
        out_term_re[filter] <= GRAD_TERM_W'(product_rr_q1[filter])
            + GRAD_TERM_W'(product_ii_q1[filter]);
        out_term_im[filter] <= GRAD_TERM_W'(product_ir_q1[filter])
            - GRAD_TERM_W'(product_ri_q1[filter]);
      end
    end
  end

endmodule
