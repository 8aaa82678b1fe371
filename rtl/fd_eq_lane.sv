// One equalizer lane: the butterfly output of one symbol time for both
// polarizations. Each of the 60 complex products has its own stage, the
// complex add takes the next one, and four adder trees sum the 30 terms of
// each output component before the final rounding.
module fd_eq_lane
  import fd_pkg::*;
  import fd_equalizer_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  cplx_t     [TAPS-1:0] in_x,
    input  cplx_t     [TAPS-1:0] in_y,
    input  coef_set_t            in_coef,
    output cplx_t                out_x,
    output cplx_t                out_y
);

  // Local widths
  localparam int PROD_W = COEF_W + DATA_W;
  typedef logic signed [PROD_W-1:0] product_t;
  localparam int TERM_W = PROD_W + 1;
  localparam int TERMS = 2 * TAPS;
  localparam int SUM_W = TERM_W + $clog2(TERMS);

  // Round and saturate
  function automatic comp_t round_saturate(logic signed [SUM_W-1:0] value);
    return DATA_W'(fd_math_pkg::round_saturate(value, SUM_W, DATA_W, OUT_SHIFT));
  endfunction

  // Real products
  product_t [FILTERS-1:0][TAPS-1:0] product_rr_q1;
  product_t [FILTERS-1:0][TAPS-1:0] product_ii_q1;
  product_t [FILTERS-1:0][TAPS-1:0] product_ri_q1;
  product_t [FILTERS-1:0][TAPS-1:0] product_ir_q1;
  logic valid_q1;

  // Samples under taps
  cplx_t [FILTERS-1:0][TAPS-1:0] sample;

  always_comb begin
    for (int tap = 0; tap < TAPS; tap++) begin
      sample[FILTER_XX][tap] = in_x[tap];
      sample[FILTER_XY][tap] = in_y[tap];
      sample[FILTER_YX][tap] = in_x[tap];
      sample[FILTER_YY][tap] = in_y[tap];
    end
  end

  // Products register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int filter = 0; filter < FILTERS; filter++) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          product_rr_q1[filter][tap] <= PROD_W'(in_coef[filter][tap].re)
              * PROD_W'(sample[filter][tap].re);
          product_ii_q1[filter][tap] <= PROD_W'(in_coef[filter][tap].im)
              * PROD_W'(sample[filter][tap].im);
          product_ri_q1[filter][tap] <= PROD_W'(in_coef[filter][tap].re)
              * PROD_W'(sample[filter][tap].im);
          product_ir_q1[filter][tap] <= PROD_W'(in_coef[filter][tap].im)
              * PROD_W'(sample[filter][tap].re);
        end
      end
    end
  end

  // Complex add
  logic [FILTERS-1:0][TAPS-1:0][TERM_W-1:0] term_re_q2;
  logic [FILTERS-1:0][TAPS-1:0][TERM_W-1:0] term_im_q2;
  logic valid_q2;

  // Terms register
  always_ff @(posedge clk) begin
    if (valid_q1) begin
      for (int filter = 0; filter < FILTERS; filter++) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          term_re_q2[filter][tap] <= TERM_W'(product_rr_q1[filter][tap])
              - TERM_W'(product_ii_q1[filter][tap]);
          term_im_q2[filter][tap] <= TERM_W'(product_ri_q1[filter][tap])
              + TERM_W'(product_ir_q1[filter][tap]);
        end
      end
    end
  end

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
    end else begin
      valid_q1 <= in_valid;
      valid_q2 <= valid_q1;
    end
  end

  // Output adder trees
  localparam int COLUMN_X_RE = 0;
  localparam int COLUMN_X_IM = 1;
  localparam int COLUMN_Y_RE = 2;
  localparam int COLUMN_Y_IM = 3;
  localparam int COLUMNS = 4;

  logic [COLUMNS-1:0][SUM_W-1:0] sum;
  logic sum_valid;

  // Adder tree
  fd_adder_tree #(
      .COLUMNS(COLUMNS),
      .N      (TERMS),
      .IN_W   (TERM_W)
  ) u_tree (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid_q2),
      .in_data({
        term_im_q2[FILTER_YY],
        term_im_q2[FILTER_YX],
        term_re_q2[FILTER_YY],
        term_re_q2[FILTER_YX],
        term_im_q2[FILTER_XY],
        term_im_q2[FILTER_XX],
        term_re_q2[FILTER_XY],
        term_re_q2[FILTER_XX]
      }),
      .out_valid(sum_valid),
      .out_sum(sum)
  );

  // Rounding and saturation
  always_ff @(posedge clk) begin
    if (sum_valid) begin
      out_x.re <= round_saturate($signed(sum[COLUMN_X_RE]));
      out_x.im <= round_saturate($signed(sum[COLUMN_X_IM]));
      out_y.re <= round_saturate($signed(sum[COLUMN_Y_RE]));
      out_y.im <= round_saturate($signed(sum[COLUMN_Y_IM]));
    end
  end

endmodule
