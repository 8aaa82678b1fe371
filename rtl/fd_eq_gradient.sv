// Block gradient of the 60 equalizer taps. Every lane forms the error times
// the conjugate reduced sample for each filter and tap, and one adder tree per
// tap component sums the lanes. The sum is rounded to the block mean, so its
// scale does not depend on LANES.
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

  localparam int SUM_W = GRAD_TERM_W + LANE_W;
  localparam int LANE_LATENCY = 2;
  localparam int TREE_LATENCY = (LANE_W + 1) / 2;
  localparam int TAG_LATENCY = LANE_LATENCY + TREE_LATENCY;

  // Lane products
  logic [LANES-1:0][GRAD_COLUMNS-1:0][GRAD_TERM_W-1:0] lane_term;
  logic [GRAD_COLUMNS-1:0][LANES-1:0][GRAD_TERM_W-1:0] column_term;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    fd_eq_gradient_lane u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (in_valid),
        .in_error_x  (in_error.x[lane]),
        .in_error_y  (in_error.y[lane]),
        .in_samples_x(in_samples.x[2*lane+:TAPS]),
        .in_samples_y(in_samples.y[2*lane+:TAPS]),
        .out_term    (lane_term[lane])
    );

    // Lane terms by column
    for (genvar column = 0; column < GRAD_COLUMNS; column++) begin : g_column
      assign column_term[column][lane] = lane_term[lane][column];
    end
  end

  // Tag beside lanes and trees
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

  // Lane sums per tap component
  logic [GRAD_COLUMNS-1:0][SUM_W-1:0] sum;
  logic [GRAD_COLUMNS-1:0] sum_valid;

  for (genvar column = 0; column < GRAD_COLUMNS; column++) begin : g_tree
    fd_adder_tree #(
        .COLUMNS(1),
        .N      (LANES),
        .IN_W   (GRAD_TERM_W)
    ) u_tree (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (tag_valid_q[LANE_LATENCY-1]),
        .in_data  (column_term[column]),
        .out_valid(sum_valid[column]),
        .out_sum  (sum[column])
    );
  end

  // Block mean
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= &sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (&sum_valid) begin
      for (int filter = 0; filter < FILTERS; filter++) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          out_gradient[filter][tap].re <= GRAD_W'(fd_math_pkg::round_saturate(
              $signed(sum[2*(filter*TAPS+tap)]), SUM_W, GRAD_W, LANE_W
          ));
          out_gradient[filter][tap].im <= GRAD_W'(fd_math_pkg::round_saturate(
              $signed(sum[2*(filter*TAPS+tap)+1]), SUM_W, GRAD_W, LANE_W
          ));
        end
      end
      out_tag <= tag_q[TAG_LATENCY-1];
    end
  end

endmodule
