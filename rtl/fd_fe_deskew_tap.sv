// One deskew filter output, four tap products and their rounded sum. The window
// is ordered oldest first, so tap j takes window sample 3 - j.
module fd_fe_deskew_tap
  import fd_pkg::*;
#(
    localparam int TAPS = 4,
    localparam int TAP_W = 14,
    localparam int SAMPLE_W = 13
) (
    input  logic                                  clk,
    input  logic        [         1:0]            stage_valid,
    input  logic signed [    TAPS-1:0][TAP_W-1:0] in_taps,
    input  adc_t        [    TAPS-1:0]            in_window,
    output logic        [SAMPLE_W-1:0]            out_sample
);

  // Local widths
  localparam int PRODUCT_W = ADC_W + TAP_W;
  localparam int SUM_W = PRODUCT_W + 2;
  localparam int ROUND_SHIFT = 8;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // Tap product register
  product_t [TAPS-1:0] product_q;

  // Tap products
  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      for (int j = 0; j < TAPS; j++) begin
        product_q[j] <= product_t'($signed(in_taps[j])) * product_t'(in_window[TAPS-1-j]);
      end
    end
  end

  // Tap sum and rounding
  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      out_sample <= SAMPLE_W'((sum_t'(product_q[0]) + sum_t'(product_q[1])
          + sum_t'(product_q[2]) + sum_t'(product_q[3])
          + (sum_t'(1) <<< (ROUND_SHIFT - 1))) >>> ROUND_SHIFT);
    end
  end

endmodule
