// Output sums of one equalizer lane: four adder trees over the 30 terms of
// each output component, then the final rounding to the sample width.
module fd_eq_lane_sum
  import fd_pkg::*;
  import fd_equalizer_pkg::*;
(
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  logic                                                          in_valid,
    input  logic  [LANE_COLUMNS-1:0][FILTER_TERMS-1:0][FILTER_TERM_W-1:0] in_term,
    output cplx_t                                                         out_x,
    output cplx_t                                                         out_y
);

  localparam int SUM_W = FILTER_TERM_W + $clog2(FILTER_TERMS);

  // Round and saturate
  function automatic comp_t round_saturate(logic signed [SUM_W-1:0] value);
    return DATA_W'(fd_math_pkg::round_saturate(value, SUM_W, DATA_W, OUT_SHIFT));
  endfunction

  logic [LANE_COLUMNS-1:0][SUM_W-1:0] sum;
  logic sum_valid;

  // Adder tree
  fd_adder_tree #(
      .COLUMNS(LANE_COLUMNS),
      .N      (FILTER_TERMS),
      .IN_W   (FILTER_TERM_W)
  ) u_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_term),
      .out_valid(sum_valid),
      .out_sum  (sum)
  );

  // Rounding and saturation
  always_ff @(posedge clk) begin
    if (sum_valid) begin
      out_x.re <= round_saturate($signed(sum[LANE_COLUMN_X_RE]));
      out_x.im <= round_saturate($signed(sum[LANE_COLUMN_X_IM]));
      out_y.re <= round_saturate($signed(sum[LANE_COLUMN_Y_RE]));
      out_y.im <= round_saturate($signed(sum[LANE_COLUMN_Y_IM]));
    end
  end

endmodule
