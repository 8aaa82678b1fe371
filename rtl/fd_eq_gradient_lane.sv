// Gradient products of one lane
module fd_eq_gradient_lane
  import fd_pkg::*;
  import fd_equalizer_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     in_valid,
    input  err_t                                     in_error_x,
    input  err_t                                     in_error_y,
    input  red_t [        TAPS-1:0]                  in_samples_x,
    input  red_t [        TAPS-1:0]                  in_samples_y,
    output logic [GRAD_COLUMNS-1:0][GRAD_TERM_W-1:0] out_term
);

  localparam int PROD_W = ERR_W + RED_W;
  typedef logic signed [PROD_W-1:0] product_t;

  // Errors and samples
  err_t [FILTERS-1:0] error;
  red_t [FILTERS-1:0][TAPS-1:0] sample;

  assign error[FILTER_XX]  = in_error_x;
  assign error[FILTER_XY]  = in_error_x;
  assign error[FILTER_YX]  = in_error_y;
  assign error[FILTER_YY]  = in_error_y;
  assign sample[FILTER_XX] = in_samples_x;
  assign sample[FILTER_XY] = in_samples_y;
  assign sample[FILTER_YX] = in_samples_x;
  assign sample[FILTER_YY] = in_samples_y;

  // Real products
  product_t [FILTERS-1:0][TAPS-1:0] product_rr_q1;
  product_t [FILTERS-1:0][TAPS-1:0] product_ii_q1;
  product_t [FILTERS-1:0][TAPS-1:0] product_ir_q1;
  product_t [FILTERS-1:0][TAPS-1:0] product_ri_q1;
  logic valid_q1;

  // Products register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int filter = 0; filter < FILTERS; filter++) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          product_rr_q1[filter][tap] <= PROD_W'(error[filter].re) * PROD_W'(sample[filter][tap].re);
          product_ii_q1[filter][tap] <= PROD_W'(error[filter].im) * PROD_W'(sample[filter][tap].im);
          product_ir_q1[filter][tap] <= PROD_W'(error[filter].im) * PROD_W'(sample[filter][tap].re);
          product_ri_q1[filter][tap] <= PROD_W'(error[filter].re) * PROD_W'(sample[filter][tap].im);
        end
      end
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

  // Conjugate complex add
  logic [FILTERS-1:0][TAPS-1:0][GRAD_TERM_W-1:0] term_re_q2;
  logic [FILTERS-1:0][TAPS-1:0][GRAD_TERM_W-1:0] term_im_q2;

  // Terms register
  always_ff @(posedge clk) begin
    if (valid_q1) begin
      for (int filter = 0; filter < FILTERS; filter++) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          term_re_q2[filter][tap] <= GRAD_TERM_W'(product_rr_q1[filter][tap])
              + GRAD_TERM_W'(product_ii_q1[filter][tap]);
          term_im_q2[filter][tap] <= GRAD_TERM_W'(product_ir_q1[filter][tap])
              - GRAD_TERM_W'(product_ri_q1[filter][tap]);
        end
      end
    end
  end

  // Real then imaginary parts
  for (genvar filter = 0; filter < FILTERS; filter++) begin : g_filter
    for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
      assign out_term[2*(filter*TAPS+tap)]   = term_re_q2[filter][tap];
      assign out_term[2*(filter*TAPS+tap)+1] = term_im_q2[filter][tap];
    end
  end

endmodule
