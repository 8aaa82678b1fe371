// Block gradient of the 60 equalizer taps. For every tap, each lane forms its
// error times the conjugate reduced sample under the tap for the four filters,
// and the tap's sum module adds the lanes and rounds to the block mean. The
// engine is split by tap rather than by lane, because each tap's sums run
// across every lane.
module fd_eq_gradient
  import fd_pkg::*;
  import fd_equalizer_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       in_valid,
    input  grad_tag_t  in_tag,
    input  err_block_t in_error,
    input  red_block_t in_samples,
    output logic       out_valid,
    output grad_tag_t  out_tag,
    output grad_set_t  out_gradient
);

  localparam int PRODUCT_LATENCY = 2;
  localparam int TREE_LATENCY = (LANE_W + 1) / 2;
  localparam int TAG_LATENCY = PRODUCT_LATENCY + TREE_LATENCY + 1;

  // Tag beside products, trees and rounding
  logic [TAG_LATENCY-1:0] tag_valid_q;
  grad_tag_t [TAG_LATENCY-1:0] tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[TAG_LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      tag_q[0] <= in_tag;
    end
    for (int stage = 1; stage < TAG_LATENCY; stage++) begin
      if (tag_valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  assign out_valid = tag_valid_q[TAG_LATENCY-1];
  assign out_tag   = tag_q[TAG_LATENCY-1];

  // Per-tap products and sums
  for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
    logic [LANES-1:0][FILTERS-1:0][GRAD_TERM_W-1:0] lane_term_re;
    logic [LANES-1:0][FILTERS-1:0][GRAD_TERM_W-1:0] lane_term_im;
    logic [GRAD_COLUMNS-1:0][LANES-1:0][GRAD_TERM_W-1:0] column_term;
    grad_t [FILTERS-1:0] tap_gradient;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      fd_eq_gradient_tap u_tap (
          .clk        (clk),
          .rst_n      (rst_n),
          .in_valid   (in_valid),
          .in_error_x (in_error.x[lane]),
          .in_error_y (in_error.y[lane]),
          .in_sample_x(in_samples.x[2*lane+tap]),
          .in_sample_y(in_samples.y[2*lane+tap]),
          .out_term_re(lane_term_re[lane]),
          .out_term_im(lane_term_im[lane])
      );

      // Real then imaginary part of each filter
      for (genvar filter = 0; filter < FILTERS; filter++) begin : g_filter
        assign column_term[2*filter][lane]   = lane_term_re[lane][filter];
        assign column_term[2*filter+1][lane] = lane_term_im[lane][filter];
      end
    end

    fd_eq_gradient_sum u_sum (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (tag_valid_q[PRODUCT_LATENCY-1]),
        .in_term     (column_term),
        .out_gradient(tap_gradient)
    );

    for (genvar filter = 0; filter < FILTERS; filter++) begin : g_gradient
      assign out_gradient[filter][tap] = tap_gradient[filter];
    end
  end

endmodule
