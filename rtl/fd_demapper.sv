// Demapper. Each block goes through the frame masks, the noise estimate and
// gains of both polarizations and the per-lane LLRs, and its payload symbols
// are then compacted and packed into full FEC words. The damaged bits, frame
// start, flush request and commit-done mark travel down the pipeline with the block.
module fd_demapper
  import fd_pkg::*;
  import fd_demapper_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       cpr_dm_valid,
    input  symbol_block_t              cpr_dm_block,
    /* verilator lint_off UNUSEDSIGNAL */
    // Sequence number unused
    input  block_tag_t                 cpr_dm_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  frame_tag_t                 cpr_dm_frame,
    input  frame_cfg_t                 ctrl_dm_frame_cfg,
    output logic                       dm_fec_valid,
    output llr_block_t                 dm_fec_llr,
    output logic          [ LANES-1:0] dm_fec_lane_mask,
    output logic                       dm_fec_frame_start,
    output logic          [LANE_W-1:0] dm_fec_start_lane,
    output logic                       dm_fec_damaged,
    output dm_status_t                 dm_ctrl_status
);


  // Local sizes
  localparam int GROUPS = DM_GROUPS;

  // Pipeline latency budget
  if (DM_LLR_STAGE + PACK_LAT > LAT_DM) begin : g_over_budget
    $error("demapper pipeline of %0d cycles exceeds LAT_DM", DM_LLR_STAGE + PACK_LAT);
  end

  // Input, masks and alignment
  logic aligned_valid;
  align_shared_t aligned;
  symbol_block_t aligned_block;
  logic [LANES-1:0] aligned_epoch;
  logic [LANES-1:0] aligned_damaged;
  logic [LANES-1:0] aligned_start;
  logic [LANES-1:0] header;
  logic [LANES-1:0] pilot;
  logic [LANES-1:0] known_pilot;
  logic [LANES-1:0] noise_x_re;
  logic [LANES-1:0] noise_x_im;
  logic [LANES-1:0] noise_y_re;
  logic [LANES-1:0] noise_y_im;

  fd_demapper_align u_align (
      .clk                (clk),
      .rst_n              (rst_n),
      .cpr_dm_valid       (cpr_dm_valid),
      .cpr_dm_block       (cpr_dm_block),
      .cpr_dm_tag         (cpr_dm_tag),
      .cpr_dm_frame       (cpr_dm_frame),
      .ctrl_dm_frame_cfg  (ctrl_dm_frame_cfg),
      .aligned_valid      (aligned_valid),
      .aligned            (aligned),
      .aligned_block      (aligned_block),
      .aligned_epoch      (aligned_epoch),
      .aligned_damaged    (aligned_damaged),
      .aligned_start      (aligned_start),
      .aligned_header     (header),
      .aligned_pilot      (pilot),
      .aligned_known_pilot(known_pilot),
      .noise_x_re         (noise_x_re),
      .noise_x_im         (noise_x_im),
      .noise_y_re         (noise_y_re),
      .noise_y_im         (noise_y_im)
  );

  // Noise estimates
  logic [1:0] noise_valid;
  logic [1:0][POSITION_W-1:0] noise_position;
  logic [1:0][MANTISSA_W-1:0] noise_mantissa;

  fd_demapper_noise u_noise_x (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (aligned_valid),
      .in_pilot      (known_pilot),
      .in_symbol     (aligned_block.x),
      .in_bit_re     (noise_x_re),
      .in_bit_im     (noise_x_im),
      .in_noise_shift(aligned.noise_shift),
      .out_valid     (noise_valid[0]),
      .out_position  (noise_position[0]),
      .out_mantissa  (noise_mantissa[0])
  );

  fd_demapper_noise u_noise_y (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (aligned_valid),
      .in_pilot      (known_pilot),
      .in_symbol     (aligned_block.y),
      .in_bit_re     (noise_y_re),
      .in_bit_im     (noise_y_im),
      .in_noise_shift(aligned.noise_shift),
      .out_valid     (noise_valid[1]),
      .out_position  (noise_position[1]),
      .out_mantissa  (noise_mantissa[1])
  );

  // Gains, ranks and the symbol line
  logic [GROUPS-1:0][DM_SIDE_STAGES-1:0] side_group_valid;
  symbol_block_t lane_block;
  logic [LANES-1:0] lane_copy;
  logic [DM_COPIES-1:0][1:0] lane_format;
  logic [DM_COPIES-1:0][DM_COPIES-1:0][GAIN_W-1:0] gain;
  level_set_t [DM_COPIES-1:0][DM_COPIES-1:0] level;
  logic llr_valid;
  side_lane_t [LANES-1:0] llr_lane;
  side_shared_t llr_shared;

  fd_demapper_scale u_scale (
      .clk            (clk),
      .rst_n          (rst_n),
      .aligned_valid  (aligned_valid),
      .aligned        (aligned),
      .aligned_block  (aligned_block),
      .aligned_epoch  (aligned_epoch),
      .aligned_damaged(aligned_damaged),
      .aligned_start  (aligned_start),
      .aligned_header (header),
      .aligned_pilot  (pilot),
      .noise_valid    (noise_valid),
      .noise_position (noise_position),
      .noise_mantissa (noise_mantissa),
      .lane_valid     (side_group_valid),
      .lane_block     (lane_block),
      .lane_copy      (lane_copy),
      .lane_format    (lane_format),
      .lane_gain      (gain),
      .lane_level     (level),
      .llr_valid      (llr_valid),
      .llr_lane       (llr_lane),
      .llr_shared     (llr_shared),
      .commit_done    (dm_ctrl_status.commit_done)
  );

  // Lane LLRs
  llr_vec_t llr_x;
  llr_vec_t llr_y;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    fd_demapper_lane u_lane (
        .clk        (clk),
        .stage_valid(side_group_valid[lane/DM_GROUP_LANES]),
        .in_symbol_x(lane_block.x[lane]),
        .in_symbol_y(lane_block.y[lane]),
        .in_copy    (lane_copy[lane]),
        .in_format  (lane_format),
        .in_gain    (gain),
        .in_level   (level),
        .out_llr_x  (llr_x[lane]),
        .out_llr_y  (llr_y[lane])
    );
  end

  // Differential decoding, compaction and packing
  fd_demapper_output u_output (
      .clk               (clk),
      .rst_n             (rst_n),
      .llr_valid         (llr_valid),
      .llr_x             (llr_x),
      .llr_y             (llr_y),
      .llr_lane          (llr_lane),
      .llr_shared        (llr_shared),
      .dm_fec_valid      (dm_fec_valid),
      .dm_fec_llr        (dm_fec_llr),
      .dm_fec_lane_mask  (dm_fec_lane_mask),
      .dm_fec_frame_start(dm_fec_frame_start),
      .dm_fec_start_lane (dm_fec_start_lane),
      .dm_fec_damaged    (dm_fec_damaged),
      .frame_out         (dm_ctrl_status.frame_out)
  );

endmodule
