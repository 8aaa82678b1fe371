// Assertions of the frame synchronizer
module fd_framesync_checker
  import fd_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          foe_fs_valid,
    input logic          fs_cpr_valid,
    input symbol_block_t fs_cpr_block,
    input block_tag_t    fs_cpr_tag,
    input nco_tag_t      fs_cpr_nco,
    input frame_tag_t    fs_cpr_frame,
    input fs_status_t    fs_ctrl_status
);

  localparam int LATENCY = 10;
  localparam int FILL_W = $clog2(FS_WINDOW_BLOCKS + 1);

  logic [FILL_W-1:0] fill_q;
  logic [LATENCY-1:0] valid_delay_q;
  logic previous_lock_q;
  logic [INDEX_W-1:0] previous_index_q;
  logic [INDEX_W-1:0] index_step;
  logic [LANES-2:0] epoch_edges;

  // Window arrived before leaving
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
      valid_delay_q <= '0;
      previous_lock_q <= 1'b0;
      previous_index_q <= '0;
    end else begin
      if (foe_fs_valid && (fill_q != FILL_W'(FS_WINDOW_BLOCKS - 1))) begin
        fill_q <= fill_q + 1'b1;
      end
      valid_delay_q <= {
        valid_delay_q[LATENCY-2:0], foe_fs_valid && (fill_q == FILL_W'(FS_WINDOW_BLOCKS - 1))
      };
      if (fs_cpr_valid) begin
        previous_lock_q  <= fs_cpr_frame.lock;
        previous_index_q <= fs_cpr_frame.index;
      end
    end
  end

  // Index step and epoch edges
  assign index_step  = INDEX_W'(LANES) << fs_cpr_tag.drop;
  assign epoch_edges = fs_cpr_frame.epoch[LANES-1:1] ^ fs_cpr_frame.epoch[LANES-2:0];

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) fs_cpr_valid == valid_delay_q[LATENCY-1]);

  // Continuous frame index
  a_index_continuous :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fs_cpr_valid && fs_cpr_frame.lock && previous_lock_q)
      || (fs_cpr_frame.index == previous_index_q + index_step));

  // Unlocked epoch switch uniform
  a_epoch_unlocked_uniform :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fs_cpr_valid && !fs_cpr_frame.lock) || (epoch_edges == '0));

  // Single locked epoch switch
  a_epoch_single_switch :
  assert property (@(posedge clk) disable iff (!rst_n) !fs_cpr_valid || ($countones(
      epoch_edges
  ) <= 1));

  a_epoch_switch_at_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fs_cpr_valid && (epoch_edges != '0))
      || !fs_cpr_frame.lock
      || (fs_cpr_frame.index + INDEX_W'($clog2(
      epoch_edges
  ) + 1) == '0) || ($countones(
      epoch_edges
  ) != 1));

  // Events with output block
  a_events_with_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      fs_cpr_valid || !(fs_ctrl_status.locked_event || fs_ctrl_status.unlocked_event
      || fs_ctrl_status.header_found || fs_ctrl_status.same_header));

  a_same_header_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fs_ctrl_status.same_header || (!fs_ctrl_status.lock && !fs_cpr_frame.lock));

  a_locked_event_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fs_ctrl_status.locked_event || (fs_ctrl_status.lock && fs_cpr_frame.lock));

  a_unlocked_event_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fs_ctrl_status.unlocked_event || (!fs_ctrl_status.lock && !fs_cpr_frame.lock));

  a_block_known :
  assert property (@(posedge clk) disable iff (!rst_n) !fs_cpr_valid || !$isunknown(
      {fs_cpr_block, fs_cpr_tag, fs_cpr_nco, fs_cpr_frame}
  ));

  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(fs_ctrl_status));

endmodule

// Checker binding
bind fd_framesync fd_framesync_checker u_fd_framesync_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .foe_fs_valid  (foe_fs_valid),
    .fs_cpr_valid  (fs_cpr_valid),
    .fs_cpr_block  (fs_cpr_block),
    .fs_cpr_tag    (fs_cpr_tag),
    .fs_cpr_nco    (fs_cpr_nco),
    .fs_cpr_frame  (fs_cpr_frame),
    .fs_ctrl_status(fs_ctrl_status)
);
