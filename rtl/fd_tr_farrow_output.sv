// One output sample of the Farrow interpolator for all four components:
// tap products, pair sums, then the final sum with rounding and saturation.
// Each component's window is ordered oldest first, so tap j takes window
// sample 3 - j.
module fd_tr_farrow_output
  import fd_pkg::*;
#(
    localparam int TAPS = 4,
    localparam int TAP_W = 16,
    localparam int COMPONENTS = 4
) (
    input  logic                                    clk,
    input  logic        [           2:0]            stage_valid,
    input  logic signed [      TAPS-1:0][TAP_W-1:0] in_taps,
    input  comp_t       [COMPONENTS-1:0][ TAPS-1:0] in_window,
    output comp_t       [COMPONENTS-1:0]            out_result
);

  localparam int TAP_FRAC = 14;
  localparam int PRODUCT_W = DATA_W + TAP_W;
  localparam int PAIR_W = PRODUCT_W + 1;
  localparam int SUM_W = PRODUCT_W + 2;

  // Stage types
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  product_t [COMPONENTS-1:0][TAPS-1:0] product_q;
  pair_t [COMPONENTS-1:0][1:0] pair_q;
  comp_t [COMPONENTS-1:0] result_q;

  // Tap products
  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      for (int c = 0; c < COMPONENTS; c++) begin
        for (int j = 0; j < TAPS; j++) begin
          product_q[c][j] <= product_t'($signed(in_taps[j])) * product_t'(in_window[c][TAPS-1-j]);
        end
      end
    end
  end

  // Pair sums
  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      for (int c = 0; c < COMPONENTS; c++) begin
        pair_q[c][0] <= pair_t'(product_q[c][0]) + pair_t'(product_q[c][1]);
        pair_q[c][1] <= pair_t'(product_q[c][2]) + pair_t'(product_q[c][3]);
      end
    end
  end

  // Final sum, rounding and saturation
  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      for (int c = 0; c < COMPONENTS; c++) begin
        result_q[c] <=
            DATA_W'(fd_math_pkg::round_saturate(sum_t'(sum_t'(pair_q[c][0]) + sum_t'(pair_q[c][1])),
                                                SUM_W, DATA_W, TAP_FRAC));
      end
    end
  end

  assign out_result = result_q;

endmodule
