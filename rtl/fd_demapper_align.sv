// Demapper input and alignment. The input stage tracks frame damage, the flush
// after a loss of lock and the block on which a commit's copy takes effect. The
// frame masks and known pilot bits take MASK_LAT cycles, and the block waits
// beside them in registers so that both leave together.
module fd_demapper_align
  import fd_pkg::*;
  import fd_demapper_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      cpr_dm_valid,
    input  symbol_block_t             cpr_dm_block,
    /* verilator lint_off UNUSEDSIGNAL */
    // Sequence number unused
    input  block_tag_t                cpr_dm_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  frame_tag_t                cpr_dm_frame,
    input  frame_cfg_t                ctrl_dm_frame_cfg,
    output logic                      aligned_valid,
    output align_shared_t             aligned,
    output symbol_block_t             aligned_block,
    output logic          [LANES-1:0] aligned_epoch,
    output logic          [LANES-1:0] aligned_damaged,
    output logic          [LANES-1:0] aligned_start,
    output logic          [LANES-1:0] aligned_header,
    output logic          [LANES-1:0] aligned_pilot,
    output logic          [LANES-1:0] aligned_known_pilot,
    output logic          [LANES-1:0] noise_x_re,
    output logic          [LANES-1:0] noise_x_im,
    output logic          [LANES-1:0] noise_y_re,
    output logic          [LANES-1:0] noise_y_im
);

  // Local sizes
  localparam int COPIES = DM_COPIES;
  localparam int MASK_LAT = DM_MASK_LAT;
  localparam int PAYLOAD_START = HEADER_LEN + 1;
  // Lanes per valid copy
  localparam int GROUP_LANES = DM_GROUP_LANES;
  localparam int GROUPS = LANES / GROUP_LANES;

  // Configuration copies
  frame_cfg_t [COPIES-1:0] copy_cfg;

  // Register reset values
  localparam frame_cfg_t FRAME_RESET = '{
      format: FMT_QPSK,
      spacing: 8'd32,
      seed_x: SEED_X_DEFAULT,
      seed_y: SEED_Y_DEFAULT,
      blind: 1'b0,
      avg_m: 2'd1,
      window_n: 4'd7,
      ml_stages: 2'd0,
      bps_16: 1'b0,
      triangular: 1'b0,
      noise_shift: 4'd4,
      llr_shift: 4'd4
  };

  fd_cfg_copy #(
      .WIDTH          ($bits(frame_cfg_t)),
      .COPIES         (COPIES),
      .FOLLOW_IN_RESET(1'b0),
      .RESET_CFG      (FRAME_RESET)
  ) u_cfg_copy (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (cpr_dm_valid && cpr_dm_tag.commit),
      .load_index(cpr_dm_frame.cfg_epoch),
      .active_cfg(ctrl_dm_frame_cfg),
      .copy_cfg  (copy_cfg)
  );


  // Lane register type
  typedef struct packed {
    cplx_t x;
    cplx_t y;
    logic  epoch;
    logic  damaged;
    logic  start;
  } align_lane_t;

  // Lock, damage and commit state
  logic lock_previous_q;
  logic damaged_q;
  logic armed_q;
  logic armed_epoch_q;
  logic [LANES-1:0] lane_damaged;
  logic [LANES-1:0] lane_start;
  logic damaged_d;
  logic flush;
  logic commit_here;
  logic armed;
  logic armed_epoch;

  // Frame damage and flush
  always_comb begin
    logic frame_damaged;
    logic [INDEX_W:0] frame_index;

    // A frame index 0 on lane 0 starts a clean frame before the drop applies.
    frame_damaged = ((cpr_dm_frame.index == '0) ? 1'b0 : damaged_q) || cpr_dm_tag.drop;
    damaged_d = frame_damaged;
    lane_damaged = '0;
    lane_start = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      frame_index = {1'b0, cpr_dm_frame.index} + (INDEX_W + 1)'(lane);
      if (frame_index[INDEX_W]) begin
        damaged_d = 1'b0;
      end else begin
        lane_damaged[lane] = frame_damaged;
      end
      lane_start[lane] = frame_index[INDEX_W-1:0] == INDEX_W'(PAYLOAD_START);
    end
    if (!cpr_dm_frame.lock) begin
      damaged_d = 1'b0;
      lane_damaged = '0;
    end

    flush = !cpr_dm_frame.lock && lock_previous_q;

    armed = cpr_dm_tag.commit || armed_q;
    armed_epoch = cpr_dm_tag.commit ? cpr_dm_frame.cfg_epoch : armed_epoch_q;
    commit_here = armed && (cpr_dm_frame.epoch[0] == armed_epoch);
  end

  // Block state registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_previous_q <= 1'b0;
      damaged_q <= 1'b0;
      armed_q <= 1'b0;
      armed_epoch_q <= 1'b0;
    end else if (cpr_dm_valid) begin
      lock_previous_q <= cpr_dm_frame.lock;
      damaged_q <= damaged_d;
      armed_q <= armed && !commit_here;
      armed_epoch_q <= armed_epoch;
    end
  end

  // Input registers
  typedef struct packed {
    symbol_block_t block;
    frame_tag_t frame;
    logic drop;
    logic flush;
    logic commit_done;
    logic [LANES-1:0] damaged;
    logic [LANES-1:0] start;
  } input_t;

  logic   in_valid_q;
  input_t in_q;

  // Input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= cpr_dm_valid;
    end
  end

  // The copies are read one cycle later, after a marked block has loaded its copy.
  always_ff @(posedge clk) begin
    if (cpr_dm_valid) begin
      in_q.block <= cpr_dm_block;
      in_q.frame <= cpr_dm_frame;
      in_q.drop <= cpr_dm_tag.drop && cpr_dm_frame.lock;
      in_q.flush <= flush;
      in_q.commit_done <= commit_here;
      in_q.damaged <= lane_damaged;
      in_q.start <= lane_start;
    end
  end

  // Per-block copy fields
  copy_fields_t [COPIES-1:0] copy_fields;
  logic [COPIES-1:0][SPACING_W-1:0] copy_spacing;
  logic [COPIES-1:0][PRBS_W-1:0] copy_seed_x;
  logic [COPIES-1:0][PRBS_W-1:0] copy_seed_y;

  // Per-copy fields
  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      copy_fields[copy].format = copy_cfg[copy].format;
      copy_fields[copy].llr_shift = copy_cfg[copy].llr_shift;
      copy_fields[copy].blind = copy_cfg[copy].blind;
      copy_spacing[copy] = copy_cfg[copy].spacing;
      copy_seed_x[copy] = copy_cfg[copy].seed_x;
      copy_seed_y[copy] = copy_cfg[copy].seed_y;
    end
  end

  // Masks and known bits
  logic mask_valid;
  logic prbs_x_valid;
  logic prbs_y_valid;
  logic [LANES-1:0] bit_x_re;
  logic [LANES-1:0] bit_x_im;
  logic [LANES-1:0] bit_y_re;
  logic [LANES-1:0] bit_y_im;

  /* verilator lint_off PINCONNECTEMPTY */
  // No header groups needed
  fd_frame_mask u_mask (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid_q),
      .in_index     (in_q.frame.index),
      .in_epoch     (in_q.frame.epoch),
      .in_spacing   (copy_spacing),
      .out_valid    (mask_valid),
      .out_header   (aligned_header),
      .out_group_end(),
      .out_pilot    (aligned_pilot)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Known symbol PRBS
  fd_prbs_lanes u_prbs_x (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid_q),
      .in_index  (in_q.frame.index),
      .in_epoch  (in_q.frame.epoch),
      .in_seed   (copy_seed_x),
      .out_valid (prbs_x_valid),
      .out_bit_re(bit_x_re),
      .out_bit_im(bit_x_im)
  );

  fd_prbs_lanes u_prbs_y (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid_q),
      .in_index  (in_q.frame.index),
      .in_epoch  (in_q.frame.epoch),
      .in_seed   (copy_seed_y),
      .out_valid (prbs_y_valid),
      .out_bit_re(bit_y_re),
      .out_bit_im(bit_y_im)
  );

  // Block alongside the masks
  logic [MASK_LAT-1:0] align_valid_q;
  align_shared_t align_shared_q[MASK_LAT];

  // Alignment valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_valid_q <= '0;
    end else begin
      align_valid_q <= {align_valid_q[MASK_LAT-2:0], in_valid_q};
    end
  end

  // Shared alignment registers
  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      align_shared_q[0] <= '{
          lock: in_q.frame.lock,
          drop: in_q.drop,
          flush: in_q.flush,
          commit_done: in_q.commit_done,
          copy: copy_fields,
          noise_shift: copy_cfg[in_q.frame.epoch[0]].noise_shift
      };
    end
    for (int stage = 1; stage < MASK_LAT; stage++) begin
      if (align_valid_q[stage-1]) begin
        align_shared_q[stage] <= align_shared_q[stage-1];
      end
    end
  end

  // Each lane group has its own copy of the valid pipeline, so one flop enables
  // about a hundred block register bits instead of the whole block. The
  // synthesis flow keeps every *_replica_q flop apart.
  logic [GROUPS-1:0][MASK_LAT-1:0] align_group_valid;
  align_lane_t [LANES-1:0] aligned_lane;

  // Lane alignment per group
  for (genvar group = 0; group < GROUPS; group++) begin : g_align
    logic [MASK_LAT-1:0] valid_replica_q;
    align_lane_t [GROUP_LANES-1:0] lane_q[MASK_LAT];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_replica_q <= '0;
      end else begin
        valid_replica_q <= {valid_replica_q[MASK_LAT-2:0], cpr_dm_valid};
      end
    end

    always_ff @(posedge clk) begin
      if (valid_replica_q[0]) begin
        for (int slot = 0; slot < GROUP_LANES; slot++) begin
          lane_q[0][slot] <= '{
              x: in_q.block.x[group*GROUP_LANES+slot],
              y: in_q.block.y[group*GROUP_LANES+slot],
              epoch: in_q.frame.epoch[group*GROUP_LANES+slot],
              damaged: in_q.damaged[group*GROUP_LANES+slot],
              start: in_q.start[group*GROUP_LANES+slot]
          };
        end
      end
      for (int stage = 1; stage < MASK_LAT; stage++) begin
        if (valid_replica_q[stage]) begin
          lane_q[stage] <= lane_q[stage-1];
        end
      end
    end

    assign align_group_valid[group] = valid_replica_q;
    assign aligned_lane[group*GROUP_LANES+:GROUP_LANES] = lane_q[MASK_LAT-1];
  end

  // Aligned lanes
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      aligned_block.x[lane] = aligned_lane[lane].x;
      aligned_block.y[lane] = aligned_lane[lane].y;
      aligned_epoch[lane]   = aligned_lane[lane].epoch;
      aligned_damaged[lane] = aligned_lane[lane].damaged;
      aligned_start[lane]   = aligned_lane[lane].start;
    end
  end

  assign aligned_valid = align_valid_q[MASK_LAT-1];
  assign aligned = align_shared_q[MASK_LAT-1];

  // Pilots of locked blocks
  assign aligned_known_pilot = {LANES{aligned.lock}} & aligned_pilot;

  // A blind pilot is measured against its own QPSK decision.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (aligned.copy[aligned_epoch[lane]].blind) begin
        noise_x_re[lane] = aligned_block.x[lane].re < 0;
        noise_x_im[lane] = aligned_block.x[lane].im < 0;
        noise_y_re[lane] = aligned_block.y[lane].re < 0;
        noise_y_im[lane] = aligned_block.y[lane].im < 0;
      end else begin
        noise_x_re[lane] = bit_x_re[lane];
        noise_x_im[lane] = bit_x_im[lane];
        noise_y_re[lane] = bit_y_re[lane];
        noise_y_im[lane] = bit_y_im[lane];
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The mask and PRBS pipelines run in step with the block, which the checker asserts.
  logic unused_valids;
  assign unused_valids = mask_valid ^ prbs_x_valid ^ prbs_y_valid;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
