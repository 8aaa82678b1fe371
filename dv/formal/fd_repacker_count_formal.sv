// Formal harness for the repacker's sample accounting, with the sample planes
// pruned. Every sample appended must be held or accounted for by the blocks
// out: one block of samples each, one more for a flagged drop, and two fewer
// or more for an announced step. A drop or a step is announced by the next
// block out, so between the two the count is owed exactly that amount.
module fd_repacker_count_formal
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
    input logic        [SLOT_W-1:0] in_index
);

  localparam int DECISION_LAT = 3;
  localparam int COUNT_W = 8;

  typedef logic [COUNT_W-1:0] count_t;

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

  assign in_x = '0;
  assign in_y = '0;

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

  logic marker_owed_q;

  // First cycle
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;

  // Timing loop rules: whole steps, one centering step and one marker pending
  always_comb begin
    assume (in_step != -2'sd2);
    assume (in_centre_step != -2'sd2);
    if (in_valid && in_centre_step != '0) assume (!centre_pending);
    if (in_valid && in_commit) assume (!marker_pending && !marker_owed_q);
  end

  // Samples held outside the repacker's count: appended but not yet accounted
  // for by a block out, next to the repacker's own occupancy three cycles ago
  // and the samples appended since then. All of them are small, so the
  // counts need no more than a few blocks of range.
  count_t spare_q;
  count_t spare;
  count_t adjustment;
  count_t appended;
  count_t owed;
  count_t owed_q;
  count_t [DECISION_LAT-1:0] appended_q;
  count_t [DECISION_LAT-1:0] occupancy_q;
  logic drop_seen_q;
  logic [DECISION_LAT:0] drop_line_q;

  // Marker in flight and the blocks emitted since it arrived
  localparam int LANDING_BLOCKS = 6;
  logic [2:0] blocks_since_marker_q;

  assign appended = in_valid ? count_t'(SPB) + count_t'(2 * in_step) : '0;
  assign adjustment = out_valid ? (out_tag.drop ? count_t'(SPB) : '0) - count_t'(2 * out_centre.step)
      : '0;
  assign spare = spare_q - (out_valid ? count_t'(SPB) : '0) - adjustment;
  assign owed = spare - appended_q[0] - appended_q[1] - appended_q[2] - occupancy_q[DECISION_LAT-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_q <= '0;
      owed_q <= '0;
      marker_owed_q <= 1'b0;
      blocks_since_marker_q <= '0;
      appended_q <= '0;
      occupancy_q <= '0;
      drop_seen_q <= 1'b0;
      drop_line_q <= '0;
    end else begin
      spare_q <= spare + appended;
      owed_q <= owed;
      appended_q <= {appended_q[DECISION_LAT-2:0], appended};
      occupancy_q <= {occupancy_q[DECISION_LAT-2:0], count_t'(occupancy)};
      if (overflow) begin
        drop_seen_q <= 1'b1;
      end else if (out_valid) begin
        drop_seen_q <= 1'b0;
      end
      drop_line_q <= {drop_line_q[DECISION_LAT-1:0], drop_flag};
      if (in_valid && in_commit) begin
        marker_owed_q <= 1'b1;
        blocks_since_marker_q <= '0;
      end else if (out_valid && out_tag.commit) begin
        marker_owed_q <= 1'b0;
      end else if (out_valid && marker_owed_q) begin
        blocks_since_marker_q <= blocks_since_marker_q + 1'b1;
      end
    end
  end

  // Start from any legal state with no operation in flight, which holds the
  // reset state and reaches a drop within a few blocks. The harness counts
  // start in step with the repacker's occupancy and its owed announcements.
  always_comb begin
    assume (rst_n);
    if (first_q) begin
      assume (!dut.occupancy_q[0] && dut.occupancy_q <= OCCUPANCY_W'(2 * SPB - 2));
      assume (dut.op_q == '0 && !out_valid && !overflow);
      assume (dut.announce_q != -2'sd2 && dut.centre_pending_q != -2'sd2);
      assume (!(dut.drop_pending_q && dut.announce_q != '0));
      assume (drop_seen_q == dut.drop_pending_q && drop_line_q == '0 && appended_q == '0);
      assume (owed_q == (dut.drop_pending_q ? count_t'(SPB) : '0) - count_t'(2 * dut.announce_q));
      assume (spare_q == count_t'(dut.occupancy_q) + owed_q);
      assume (!dut.marker_q && !marker_owed_q && blocks_since_marker_q == '0);
      for (int i = 0; i < DECISION_LAT; i++) begin
        assume (occupancy_q[i] == count_t'(dut.occupancy_q));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!first_q) begin
      a_owed_legal :
      assert (owed == '0 || owed == count_t'(2) || owed == -count_t'(2) || owed == count_t'(SPB));
      a_owed_paid : assert (!out_valid || adjustment == owed_q);
      a_drop_flagged : assert (!out_valid || out_tag.drop == drop_seen_q);
      a_overflow_is_drop : assert (overflow == drop_line_q[DECISION_LAT]);
      a_step_legal : assert (!out_valid || out_centre.step != -2'sd2);
      a_marker_lands_once : assert (!out_valid || !out_tag.commit || marker_owed_q);
      a_marker_lands_soon : assert (blocks_since_marker_q < 3'(LANDING_BLOCKS));
      a_occupancy : assert (!occupancy[0] && occupancy <= OCCUPANCY_W'(2 * SPB - 2));
      a_block_needs_samples : assert (!out_valid || !spare[COUNT_W-1]);
    end
  end

endmodule
