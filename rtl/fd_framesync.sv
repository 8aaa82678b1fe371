// Frame synchronizer. The window module keeps the last FS_WINDOW_BLOCKS
// blocks at reduced precision, and one correlator per lane offset tests every
// header start in the oldest block against both references. The flywheel
// turns the hits into lock, frame index and epoch, while the full blocks wait
// in the window module's RAM delay line until their sideband is ready.
module fd_framesync
  import fd_pkg::*;
  import fd_framesync_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          foe_fs_valid,
    input  symbol_block_t foe_fs_block,
    input  block_tag_t    foe_fs_tag,
    input  nco_tag_t      foe_fs_nco,
    input  fs_cfg_t       ctrl_fs_cfg,
    input  frame_cfg_t    ctrl_fs_frame_cfg,
    output logic          fs_cpr_valid,
    output symbol_block_t fs_cpr_block,
    output block_tag_t    fs_cpr_tag,
    output nco_tag_t      fs_cpr_nco,
    output frame_tag_t    fs_cpr_frame,
    output fs_status_t    fs_ctrl_status
);

  // Window and correlator signals
  logic offset_valid;
  reduced_t [CORRELATED_LANES-1:0] offset_window_x;
  reduced_t [CORRELATED_LANES-1:0] offset_window_y;
  header_t offset_header_x;
  header_t offset_header_y;
  logic [THRESHOLD_W-1:0] offset_threshold;
  offset_result_t [LANES-1:0] offset_result;
  logic flywheel_valid;
  flags_t flywheel_flags;
  logic [COUNT_W-1:0] flywheel_lock_hits;
  logic [COUNT_W-1:0] flywheel_unlock_misses;
  frame_tag_t flywheel_frame;
  fs_status_t flywheel_status;

  // Window, delay line and block sideband
  fd_framesync_window u_window (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .foe_fs_valid          (foe_fs_valid),
      .foe_fs_block          (foe_fs_block),
      .foe_fs_tag            (foe_fs_tag),
      .foe_fs_nco            (foe_fs_nco),
      .ctrl_fs_cfg           (ctrl_fs_cfg),
      .ctrl_fs_frame_cfg     (ctrl_fs_frame_cfg),
      .flywheel_frame        (flywheel_frame),
      .flywheel_status       (flywheel_status),
      .offset_valid          (offset_valid),
      .offset_window_x       (offset_window_x),
      .offset_window_y       (offset_window_y),
      .offset_header_x       (offset_header_x),
      .offset_header_y       (offset_header_y),
      .offset_threshold      (offset_threshold),
      .flywheel_valid        (flywheel_valid),
      .flywheel_flags        (flywheel_flags),
      .flywheel_lock_hits    (flywheel_lock_hits),
      .flywheel_unlock_misses(flywheel_unlock_misses),
      .fs_cpr_valid          (fs_cpr_valid),
      .fs_cpr_block          (fs_cpr_block),
      .fs_cpr_tag            (fs_cpr_tag),
      .fs_cpr_nco            (fs_cpr_nco),
      .fs_cpr_frame          (fs_cpr_frame),
      .fs_ctrl_status        (fs_ctrl_status)
  );

  // One correlator per lane offset
  for (genvar offset = 0; offset < LANES; offset++) begin : g_offset
    fd_framesync_offset u_offset (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (offset_valid),
        .window_x (offset_window_x[offset+:HEADER_LEN]),
        .window_y (offset_window_y[offset+:HEADER_LEN]),
        .header_x (offset_header_x),
        .header_y (offset_header_y),
        .threshold(offset_threshold),
        .result   (offset_result[offset])
    );
  end

  // Frame flywheel
  fd_framesync_flywheel u_flywheel (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (flywheel_valid),
      .in_result       (offset_result),
      .in_flags        (flywheel_flags),
      .in_lock_hits    (flywheel_lock_hits),
      .in_unlock_misses(flywheel_unlock_misses),
      .frame           (flywheel_frame),
      .status          (flywheel_status)
  );

endmodule
