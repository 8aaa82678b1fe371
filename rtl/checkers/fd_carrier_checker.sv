// Assertions of carrier recovery
module fd_carrier_checker
  import fd_pkg::*;
  import fd_carrier_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              push_valid,
    input logic          [  REF_COUNT_W-1:0] push_count,
    input logic                              pop_valid,
    input logic          [  REF_COUNT_W-1:0] pop_count,
    input logic                              pop_lock,
    input logic          [QUEUE_COUNT_W-1:0] queue_count,
    input logic                              head_last,
    input logic                              compact_valid,
    input logic          [         LANE_W:0] compact_count,
    input logic                              segment_valid,
    input segment_t      [        LANES-1:0] segment,
    input logic                              cpr_dm_valid,
    input symbol_block_t                     cpr_dm_block,
    input block_tag_t                        cpr_dm_tag,
    input frame_tag_t                        cpr_dm_frame,
    input error_fb_t                         cpr_eq_error,
    input freq_fb_t                          cpr_foe_freq,
    input cpr_status_t                       cpr_ctrl_status
);

  localparam int SUM_W = QUEUE_COUNT_W + 2;
  localparam int WIDE_W = GAP_W + RECIP_W;

  logic [SUM_W-1:0] next_count;

  assign next_count = SUM_W'(queue_count) - SUM_W'(pop_valid ? pop_count : '0)
      + SUM_W'(push_valid ? push_count : '0);

  // Phase queue never overflows or underflows
  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(push_valid || pop_valid) || (next_count <= SUM_W'(QUEUE_DEPTH)));

  a_queue_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pop_valid || (SUM_W'(pop_count) <= SUM_W'(queue_count)));

  // A locked block finds the reference after it, or the end marker, in the queue
  a_next_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pop_valid && pop_lock) || (SUM_W'(queue_count) > SUM_W'(pop_count)));

  // An unlocked block only ever removes an end marker
  a_end_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pop_valid && !pop_lock && (pop_count != '0)) || head_last);

  // At most CPR_REFS_MAX references per block
  a_reference_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !compact_valid || (compact_count <= (LANE_W + 1)'(REFS)));

  // The lane weight d * RS[g] with d <= g fits its 17 bits
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_weight_width :
    assert property (@(posedge clk) disable iff (!rst_n)
        !segment_valid
        || ((WIDE_W'(segment[lane].gap) * WIDE_W'(segment[lane].recip)) < WIDE_W'(1 << WEIGHT_W)));
  end

  // Known outputs
  a_block_known :
  assert property (@(posedge clk) disable iff (!rst_n) !cpr_dm_valid || !$isunknown(
      {cpr_dm_block, cpr_dm_tag, cpr_dm_frame}
  ));

  a_error_known :
  assert property (@(posedge clk) disable iff (!rst_n) !cpr_eq_error.valid || !$isunknown(
      cpr_eq_error
  ));

  a_freq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !cpr_foe_freq.valid || !$isunknown(
      cpr_foe_freq
  ));

  // No slip correction in this release
  a_no_slip :
  assert property (@(posedge clk) disable iff (!rst_n) cpr_ctrl_status == '0);

endmodule

bind fd_carrier fd_carrier_checker u_fd_carrier_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .push_valid     (refs_valid),
    .push_count     (refs_count),
    .pop_valid      (pop_valid),
    .pop_count      (pop_count),
    .pop_lock       (u_phase.lock_1_q),
    .queue_count    (queue_count),
    .head_last      (queue_head[0].last),
    .compact_valid  (u_refs.compact_valid),
    .compact_count  (u_refs.compact_count),
    .segment_valid  (segment_valid),
    .segment        (segment),
    .cpr_dm_valid   (cpr_dm_valid),
    .cpr_dm_block   (cpr_dm_block),
    .cpr_dm_tag     (cpr_dm_tag),
    .cpr_dm_frame   (cpr_dm_frame),
    .cpr_eq_error   (cpr_eq_error),
    .cpr_foe_freq   (cpr_foe_freq),
    .cpr_ctrl_status(cpr_ctrl_status)
);
