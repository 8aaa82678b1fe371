// Formal harness for fd_tr_repacker. The solver marks one contributed sample
// of its choice in bit 0 of x.re, and every other sample is 0 there. The
// harness counts the samples ahead of the mark from the blocks in and the
// blocks out, so the mark must leave once, on exactly that lane, unless a
// flagged drop or an announced removal took it out or a repeat sent it twice.
module fd_repacker_formal
  import fd_pkg::*;
#(
    localparam int INPUTS = SPB + 2,
    localparam int SLOT_W = 5,
    localparam int OCCUPANCY_W = $clog2(3 * SPB + 1)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     in_valid,
    input logic signed [       1:0] in_step,
    input logic signed [       1:0] in_centre_step,
    input logic                     in_commit,
    input logic        [SLOT_W-1:0] in_index,
    input logic                     mark,
    input logic        [SLOT_W-1:0] mark_lane
);

  cplx_t [INPUTS-1:0] in_x;
  cplx_t [INPUTS-1:0] in_y;
  logic out_valid;
  sample_block_t out_block;
  block_tag_t out_tag;
  centre_shift_t out_centre;
  logic overflow;
  logic drop_valid;
  logic [SLOT_W-1:0] drop_index;
  logic drop_flag;
  logic [OCCUPANCY_W-1:0] occupancy;
  logic marker_pending;
  logic centre_pending;

  fd_tr_repacker dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_x          (in_x),
      .in_y          (in_y),
      .in_step       (in_step),
      .in_centre_step(in_centre_step),
      .in_commit     (in_commit),
      .in_index      (in_index),
      .out_valid     (out_valid),
      .out_block     (out_block),
      .out_tag       (out_tag),
      .out_centre    (out_centre),
      .overflow      (overflow),
      .drop_valid    (drop_valid),
      .drop_index    (drop_index),
      .drop_flag     (drop_flag),
      .occupancy     (occupancy),
      .marker_pending(marker_pending),
      .centre_pending(centre_pending)
  );

  // First cycle
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;

  // The sample registers have no reset. They start at 0, so a slot that was
  // never written reads as unmarked, and its emission still moves the mark.
  always_comb begin
    if (first_q) begin
      assume (dut.g_plane[0].u_plane.trimmed_q == '0);
      assume (dut.g_plane[0].u_plane.low_q == '0);
      assume (dut.g_plane[0].u_plane.placed_q == '0);
      assume (dut.g_plane[0].u_plane.held_q == '0);
      assume (dut.g_plane[0].u_plane.pair_data == '0);
    end
  end

  // Timing loop rules: whole steps, one centering step and one marker pending
  always_comb begin
    assume (in_step != -2'sd2);
    assume (in_centre_step != -2'sd2);
    if (in_valid && in_centre_step != '0) assume (!centre_pending);
    if (in_valid && in_commit) assume (!marker_pending);
  end

  // Sample counts, signed and wide enough for three blocks and the pipeline
  localparam int COUNT_W = 9;
  localparam logic signed [COUNT_W-1:0] GONE = -COUNT_W'(3);
  typedef logic signed [COUNT_W-1:0] count_t;

  count_t held_q;
  count_t distance_q;
  count_t first_lane;
  count_t appended;
  count_t consumed;
  count_t start;
  count_t lane;
  count_t held_after_output;
  logic marked_q;
  logic drop_seen_q;
  logic [3:0] drop_line_q;

  // Mark one contributed sample, once
  assign first_lane = count_t'(2) - count_t'(2 * in_step);
  always_comb begin
    if (mark) begin
      assume (in_valid && !marked_q);
      assume (count_t'(mark_lane) >= first_lane && mark_lane < SLOT_W'(INPUTS));
    end
  end

  for (genvar i = 0; i < INPUTS; i++) begin : g_label
    assign in_x[i] = '{re: comp_t'(mark && mark_lane == SLOT_W'(i)), im: '0};
    assign in_y[i] = '0;
  end

  // A drop skips one block of samples, a removal two, and a repeat goes back two.
  assign start = (out_tag.drop ? count_t'(SPB) : '0) - count_t'(2 * out_centre.step);
  assign lane = distance_q - start;
  assign appended = in_valid ? count_t'(SPB) + count_t'(2 * in_step) : '0;
  assign consumed = out_valid ? start + count_t'(SPB) : '0;
  assign held_after_output = held_q - consumed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      distance_q <= GONE;
      marked_q <= 1'b0;
      drop_seen_q <= 1'b0;
      drop_line_q <= '0;
    end else begin
      held_q <= held_after_output + appended;
      if (mark) begin
        marked_q   <= 1'b1;
        distance_q <= held_after_output + count_t'(mark_lane) - first_lane;
      end else if (out_valid && distance_q != GONE) begin
        distance_q <= (lane - count_t'(SPB) < GONE) ? GONE : lane - count_t'(SPB);
      end
      if (overflow) begin
        drop_seen_q <= 1'b1;
      end else if (out_valid) begin
        drop_seen_q <= 1'b0;
      end
      drop_line_q <= {drop_line_q[2:0], drop_flag};
    end
  end

  // Output blocks: the mark on its lane and nowhere else
  logic [SPB-1:0] lane_in_order;
  logic [1:0] pair_in_order;
  for (genvar i = 0; i < SPB; i++) begin : g_check
    assign lane_in_order[i] = out_block.x[i].re[0] == (distance_q != GONE && lane == count_t'(i));
  end
  for (genvar i = 0; i < 2; i++) begin : g_pair
    assign pair_in_order[i] = out_centre.x[i].re[0] == (distance_q != GONE
                                                       && distance_q == count_t'(i));
  end

  // Start from any legal state with no operation in flight, which holds the
  // reset state and reaches a drop within a few blocks. The held samples are
  // all unmarked, and the harness count starts in step with the occupancy
  // and the drop or step still to be announced.
  always_comb begin
    assume (rst_n);
    if (first_q) begin
      assume (!dut.occupancy_q[0] && dut.occupancy_q <= OCCUPANCY_W'(2 * SPB - 2));
      assume (dut.op_q == '0 && !out_valid && !overflow);
      assume (dut.announce_q != -2'sd2 && dut.centre_pending_q != -2'sd2);
      assume (!(dut.drop_pending_q && dut.announce_q != '0));
      assume (held_q == count_t'(dut.occupancy_q) + (dut.drop_pending_q ? count_t'(SPB) : '0)
              - count_t'(2 * dut.announce_q));
      assume (distance_q == GONE && !marked_q);
      assume (drop_seen_q == dut.drop_pending_q && drop_line_q == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!first_q) begin
      a_whole_block : assert (!out_valid || lane_in_order == '1);
      a_drop_flagged : assert (!out_valid || out_tag.drop == drop_seen_q);
      a_removed_pair : assert (!out_valid || out_centre.step != -2'sd1 || pair_in_order == '1);
      a_step_legal : assert (!out_valid || out_centre.step != -2'sd2);
      a_no_overrun : assert (!out_valid || held_q >= count_t'(SPB) + start);
      a_occupancy : assert (!occupancy[0] && occupancy <= OCCUPANCY_W'(2 * SPB - 2));
      a_overflow_is_drop : assert (overflow == drop_line_q[3]);
    end
  end

endmodule
