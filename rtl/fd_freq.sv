// Frequency offset estimator. A 32-bit NCO steps by one frequency word per
// symbol, and the lane modules derotate both polarizations by the LANES phases
// of each block. The word is the configured base plus an integrator of the
// pilot frequency error that carrier recovery returns DELAY_FREQ blocks later,
// or the result of the frequency search once it lands.
module fd_freq
  import fd_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      eq_foe_valid,
    input  symbol_block_t             eq_foe_block,
    input  block_tag_t                eq_foe_tag,
    input  freq_fb_t                  cpr_foe_freq,
    input  foe_cfg_t                  ctrl_foe_cfg,
    input  logic                      ctrl_foe_copied,
    input  format_e                   ctrl_foe_format,
    output logic                      foe_fs_valid,
    output symbol_block_t             foe_fs_block,
    output block_tag_t                foe_fs_tag,
    output nco_tag_t                  foe_fs_nco,
    output foe_status_t               foe_ctrl_status,
    output logic          [NCO_W-1:0] foe_pm_integrator,
    output logic                      foe_ctrl_search_busy
);

  // Local sizes
  localparam int ERROR_W = 24;

  // Search, feedback and lane signals
  logic search_start;
  logic search_land;
  logic signed [NCO_W-1:0] search_result;
  logic signed [ERROR_W-1:0] buffer_freq_error;
  logic lane_valid;
  logic [LANES-1:0][PHASE_W-1:0] lane_phase;
  symbol_block_t lane_block;

  // Word, NCO and block pipeline
  fd_freq_nco u_nco (
      .clk              (clk),
      .rst_n            (rst_n),
      .eq_foe_valid     (eq_foe_valid),
      .eq_foe_block     (eq_foe_block),
      .eq_foe_tag       (eq_foe_tag),
      .ctrl_foe_cfg     (ctrl_foe_cfg),
      .ctrl_foe_copied  (ctrl_foe_copied),
      .search_land      (search_land),
      .search_result    (search_result),
      .buffer_freq_error(buffer_freq_error),
      .search_start     (search_start),
      .lane_valid       (lane_valid),
      .lane_phase       (lane_phase),
      .lane_block       (lane_block),
      .foe_fs_valid     (foe_fs_valid),
      .foe_fs_tag       (foe_fs_tag),
      .foe_fs_nco       (foe_fs_nco),
      .foe_ctrl_status  (foe_ctrl_status),
      .foe_pm_integrator(foe_pm_integrator)
  );

  // Frequency search
  fd_freq_search u_search (
      .clk          (clk),
      .rst_n        (rst_n),
      .block_valid  (eq_foe_valid),
      .block_start  (search_start),
      .block_x      (eq_foe_block.x),
      .cfg_coarse   (ctrl_foe_cfg.search_coarse),
      .cfg_fine     (ctrl_foe_cfg.search_fine),
      .cfg_format   (ctrl_foe_format),
      .search_land  (search_land),
      .search_busy  (foe_ctrl_search_busy),
      .search_result(search_result)
  );

  // Pilot frequency error
  fd_freq_feedback u_feedback (
      .clk              (clk),
      .rst_n            (rst_n),
      .cpr_foe_freq     (cpr_foe_freq),
      .block_valid      (eq_foe_valid),
      .block_seq        (eq_foe_tag.seq),
      .buffer_freq_error(buffer_freq_error)
  );

  // Lane derotation
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    fd_freq_lane u_lane (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(lane_valid),
        .in_phase(lane_phase[lane]),
        .in_x    (lane_block.x[lane]),
        .in_y    (lane_block.y[lane]),
        .out_x   (foe_fs_block.x[lane]),
        .out_y   (foe_fs_block.y[lane])
    );
  end

endmodule
