// Block gradient of one tap: the lane terms of the four filters summed over
// the block, one adder tree column per component, and rounded to the block
// mean, so the scale does not depend on LANES.
module fd_eq_gradient_sum
  import fd_pkg::*;
  import fd_equalizer_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 in_valid,
    input  logic  [GRAD_COLUMNS-1:0][LANES-1:0][GRAD_TERM_W-1:0] in_term,
    output grad_t [     FILTERS-1:0]                             out_gradient
);

  localparam int SUM_W = GRAD_TERM_W + LANE_W;

  logic [GRAD_COLUMNS-1:0][SUM_W-1:0] sum;
  logic sum_valid;

  // Lane sums
  fd_adder_tree #(
      .COLUMNS(GRAD_COLUMNS),
      .N      (LANES),
      .IN_W   (GRAD_TERM_W)
  ) u_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_term),
      .out_valid(sum_valid),
      .out_sum  (sum)
  );

  // Block mean
  always_ff @(posedge clk) begin
    if (sum_valid) begin
      for (int filter = 0; filter < FILTERS; filter++) begin
        out_gradient[filter].re <= GRAD_W'(fd_math_pkg::round_saturate(
            $signed(sum[2*filter]), SUM_W, GRAD_W, LANE_W
        ));
        out_gradient[filter].im <= GRAD_W'(fd_math_pkg::round_saturate(
            $signed(sum[2*filter+1]), SUM_W, GRAD_W, LANE_W
        ));
      end
    end
  end

endmodule
