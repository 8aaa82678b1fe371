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
  localparam int COPIES = 2;
  localparam int MASK_LAT = 5;
  // Stages from input registers
  localparam int ALIGN_STAGE = 1 + MASK_LAT;
  localparam int CONTROL_STAGE = ALIGN_STAGE + NOISE_LAT;
  localparam int SYMBOL_STAGE = CONTROL_STAGE + GAIN_LAT;
  localparam int LLR_STAGE = SYMBOL_STAGE + LANE_LAT;
  localparam int PIPE_STAGES = LLR_STAGE - ALIGN_STAGE;
  localparam int CONTROL_DEPTH = CONTROL_STAGE - ALIGN_STAGE + 2;
  localparam int LINE_DEPTH = SYMBOL_STAGE - ALIGN_STAGE + 2;
  localparam int CONTROL_ADDR_W = $clog2(CONTROL_DEPTH);
  localparam int LINE_ADDR_W = $clog2(LINE_DEPTH);
  localparam int PAYLOAD_START = HEADER_LEN + 1;
  // Lanes per valid copy
  localparam int GROUP_LANES = 2;
  localparam int GROUPS = LANES / GROUP_LANES;

  // Pipeline latency budget
  if (LLR_STAGE + PACK_LAT > LAT_DM) begin : g_over_budget
    $error("demapper pipeline of %0d cycles exceeds LAT_DM", LLR_STAGE + PACK_LAT);
  end

  // Line addressing
  typedef logic [CONTROL_ADDR_W-1:0] control_addr_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;

  function automatic control_addr_t next_control(control_addr_t address);
    return (address == control_addr_t'(CONTROL_DEPTH - 1)) ? '0 : address + control_addr_t'(1);
  endfunction

  function automatic line_addr_t next_line(line_addr_t address);
    return (address == line_addr_t'(LINE_DEPTH - 1)) ? '0 : address + line_addr_t'(1);
  endfunction

  // Valid pipeline index
  function automatic int pipe_index(int stage);
    return stage - ALIGN_STAGE - 1;
  endfunction

  // Configuration copies
  frame_cfg_t [COPIES-1:0] copy_q;

  fd_cfg_copy #(
      .WIDTH ($bits(frame_cfg_t)),
      .COPIES(COPIES)
  ) u_cfg_copy (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (cpr_dm_valid && cpr_dm_tag.commit),
      .load_index(cpr_dm_frame.cfg_epoch),
      .active_cfg(ctrl_dm_frame_cfg),
      .copy_cfg  (copy_q)
  );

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

  // Input register types
  typedef struct packed {
    logic lock;
    logic drop;
    logic flush;
    logic commit_done;
    copy_fields_t [COPIES-1:0] copy;
    logic [3:0] noise_shift;
  } align_shared_t;

  typedef struct packed {
    cplx_t x;
    cplx_t y;
    logic  epoch;
    logic  damaged;
    logic  start;
  } align_lane_t;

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
      copy_fields[copy].format = copy_q[copy].format;
      copy_fields[copy].llr_shift = copy_q[copy].llr_shift;
      copy_fields[copy].blind = copy_q[copy].blind;
      copy_spacing[copy] = copy_q[copy].spacing;
      copy_seed_x[copy] = copy_q[copy].seed_x;
      copy_seed_y[copy] = copy_q[copy].seed_y;
    end
  end

  // Masks and known bits
  logic mask_valid;
  logic prbs_x_valid;
  logic prbs_y_valid;
  logic [LANES-1:0] header;
  logic [LANES-1:0] pilot;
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
      .out_header   (header),
      .out_group_end(),
      .out_pilot    (pilot)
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
          noise_shift: copy_q[in_q.frame.epoch[0]].noise_shift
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

  // Aligned block
  logic aligned_valid;
  align_shared_t aligned;
  symbol_block_t aligned_block;
  logic [LANES-1:0] aligned_epoch;
  logic [LANES-1:0] aligned_damaged;
  logic [LANES-1:0] aligned_start;
  logic [LANES-1:0] known_pilot;
  logic [LANES-1:0] payload;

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
  assign known_pilot = {LANES{aligned.lock}} & pilot;
  assign payload = {LANES{aligned.lock}} & ~header & ~pilot;

  // A blind pilot is measured against its own QPSK decision.
  logic [LANES-1:0] noise_x_re;
  logic [LANES-1:0] noise_x_im;
  logic [LANES-1:0] noise_y_re;
  logic [LANES-1:0] noise_y_im;

  // Noise reference bits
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

  // Stage valids after alignment
  logic [PIPE_STAGES-1:0] pipe_valid_q;

  // Pipeline valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[PIPE_STAGES-2:0], aligned_valid};
    end
  end

  // Noise power
  logic [1:0] noise_valid;
  logic [1:0][POSITION_W-1:0] noise_position;
  logic [1:0][MANTISSA_W-1:0] noise_mantissa;

  // Noise estimates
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

  // Control line to noise power
  typedef struct packed {
    copy_fields_t [COPIES-1:0] copy;
    logic [LANES-1:0] payload;
  } control_word_t;

  // Control line
  logic control_valid;
  logic control_read;
  control_addr_t control_write_addr_q;
  control_addr_t control_read_addr_q;
  control_word_t control_data;

  assign control_valid = pipe_valid_q[pipe_index(CONTROL_STAGE)];
  assign control_read  = pipe_valid_q[pipe_index(CONTROL_STAGE-1)];

  // Control line addresses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_write_addr_q <= '0;
      control_read_addr_q  <= '0;
    end else begin
      if (aligned_valid) begin
        control_write_addr_q <= next_control(control_write_addr_q);
      end
      if (control_read) begin
        control_read_addr_q <= next_control(control_read_addr_q);
      end
    end
  end

  // Control line RAM
  fd_ram_1r1w #(
      .WIDTH($bits(control_word_t)),
      .DEPTH(CONTROL_DEPTH)
  ) u_control_line (
      .clk         (clk),
      .write_enable(aligned_valid),
      .write_addr  (control_write_addr_q),
      .write_data  (control_word_t'{copy: aligned.copy, payload: payload}),
      .read_enable (control_read),
      .read_addr   (control_read_addr_q),
      .read_data   (control_data)
  );

  // Gains and level products
  logic [COPIES-1:0][COPIES-1:0][GAIN_W-1:0] gain;
  level_set_t [COPIES-1:0][COPIES-1:0] level;

  // LLR gains
  for (genvar polarization = 0; polarization < 2; polarization++) begin : g_gain
    fd_demapper_gain u_gain (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (control_valid),
        .in_position(noise_position[polarization]),
        .in_mantissa(noise_mantissa[polarization]),
        .in_copy    (control_data.copy),
        .gain       (gain[polarization]),
        .level      (level[polarization])
    );
  end

  // Payload ranks
  logic [LANES-1:0][RANK_W-1:0] rank_skip;
  logic [RANK_W-1:0] rank_count;

  fd_demapper_rank u_rank (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (control_valid),
      .in_keep  (control_data.payload),
      .out_skip (rank_skip),
      .out_count(rank_count)
  );

  // Symbol line to LLR stage
  typedef struct packed {
    logic [LANES-1:0] epoch;
    logic drop;
    logic flush;
    logic unlocked;
    logic commit_done;
    logic [LANES-1:0] damaged;
    logic [LANES-1:0] start;
    logic [LANES-1:0] payload;
    copy_fields_t [COPIES-1:0] copy;
  } side_t;

  // Symbol line words
  typedef struct packed {
    symbol_block_t block;
    side_t side;
  } line_word_t;

  typedef struct packed {
    logic drop;
    logic flush;
    logic unlocked;
    logic commit_done;
    logic [RANK_W-1:0] count;
  } side_shared_t;

  typedef struct packed {
    logic damaged;
    logic start;
    logic payload;
    logic blind;
    logic [1:0] format;
    logic [1:0] quadrant_x;
    logic [1:0] quadrant_y;
    logic [RANK_W-1:0] skip;
  } side_lane_t;

  // Symbol line
  localparam int SIDE_STAGES = LLR_STAGE - SYMBOL_STAGE;

  logic line_read;
  line_addr_t write_addr_q;
  line_addr_t read_addr_q;
  line_word_t line_write;
  line_word_t line_data;
  side_shared_t side_shared_q[SIDE_STAGES+1];

  // Symbol line addresses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q <= '0;
      read_addr_q  <= '0;
    end else begin
      if (aligned_valid) begin
        write_addr_q <= next_line(write_addr_q);
      end
      if (line_read) begin
        read_addr_q <= next_line(read_addr_q);
      end
    end
  end

  assign line_read = pipe_valid_q[pipe_index(SYMBOL_STAGE-1)];

  // Symbol line write word
  assign line_write = '{
          block: aligned_block,
          side: '{
              epoch: aligned_epoch,
              drop: aligned.drop,
              flush: aligned.flush,
              unlocked: !aligned.lock,
              commit_done: aligned.commit_done,
              damaged: aligned_damaged,
              start: aligned_start & payload,
              payload: payload,
              copy: aligned.copy
          }
      };

  // Symbol line RAM
  fd_ram_1r1w #(
      .WIDTH($bits(line_word_t)),
      .DEPTH(LINE_DEPTH)
  ) u_line (
      .clk         (clk),
      .write_enable(aligned_valid),
      .write_addr  (write_addr_q),
      .write_data  (line_write),
      .read_enable (line_read),
      .read_addr   (read_addr_q),
      .read_data   (line_data)
  );

  // Shared side pipeline
  assign side_shared_q[0] = '{
          drop: line_data.side.drop,
          flush: line_data.side.flush,
          unlocked: line_data.side.unlocked,
          commit_done: line_data.side.commit_done,
          count: rank_count
      };

  always_ff @(posedge clk) begin
    for (int stage = 1; stage <= SIDE_STAGES; stage++) begin
      if (pipe_valid_q[pipe_index(SYMBOL_STAGE+stage-1)]) begin
        side_shared_q[stage] <= side_shared_q[stage-1];
      end
    end
  end

  // Lane sideband and LLR enables
  logic [GROUPS-1:0][SIDE_STAGES-1:0] side_group_valid;
  side_lane_t [LANES-1:0] llr_lane;

  // Lane side per group
  for (genvar group = 0; group < GROUPS; group++) begin : g_side
    logic [SIDE_STAGES-1:0] valid_replica_q;
    side_lane_t [GROUP_LANES-1:0] lane_in;
    side_lane_t [GROUP_LANES-1:0] lane_q[1:SIDE_STAGES];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_replica_q <= '0;
      end else begin
        valid_replica_q <= {valid_replica_q[SIDE_STAGES-2:0], line_read};
      end
    end

    always_comb begin
      for (int slot = 0; slot < GROUP_LANES; slot++) begin
        logic copy;
        logic [1:0] format;
        cplx_t symbol_x;
        cplx_t symbol_y;
        copy = line_data.side.epoch[group*GROUP_LANES+slot];
        format = line_data.side.copy[copy].format;
        symbol_x = line_data.block.x[group*GROUP_LANES+slot];
        symbol_y = line_data.block.y[group*GROUP_LANES+slot];
        lane_in[slot] = '{
            damaged: line_data.side.damaged[group*GROUP_LANES+slot],
            start: line_data.side.start[group*GROUP_LANES+slot],
            payload: line_data.side.payload[group*GROUP_LANES+slot],
            blind: line_data.side.copy[copy].blind,
            format: (format == 2'd3) ? 2'(FMT_QPSK) : format,
            quadrant_x: quadrant_of(symbol_x.re < 0, symbol_x.im < 0),
            quadrant_y: quadrant_of(symbol_y.re < 0, symbol_y.im < 0),
            skip: rank_skip[group*GROUP_LANES+slot]
        };
      end
    end

    always_ff @(posedge clk) begin
      if (valid_replica_q[0]) begin
        lane_q[1] <= lane_in;
      end
      for (int stage = 2; stage <= SIDE_STAGES; stage++) begin
        if (valid_replica_q[stage-1]) begin
          lane_q[stage] <= lane_q[stage-1];
        end
      end
    end

    assign side_group_valid[group] = valid_replica_q;
    assign llr_lane[group*GROUP_LANES+:GROUP_LANES] = lane_q[SIDE_STAGES];
  end

  // Lane LLRs
  llr_vec_t llr_x;
  llr_vec_t llr_y;
  logic [COPIES-1:0][1:0] copy_format;

  // Copy formats from line
  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      copy_format[copy] = line_data.side.copy[copy].format;
    end
  end

  // LLR lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    fd_demapper_lane u_lane (
        .clk        (clk),
        .stage_valid(side_group_valid[lane/GROUP_LANES]),
        .in_symbol_x(line_data.block.x[lane]),
        .in_symbol_y(line_data.block.y[lane]),
        .in_copy    (line_data.side.epoch[lane]),
        .in_format  (copy_format),
        .in_gain    (gain),
        .in_level   (level),
        .out_llr_x  (llr_x[lane]),
        .out_llr_y  (llr_y[lane])
    );
  end

  // Commit done is raised when the first block of the new copy leaves the LLR stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_ctrl_status.commit_done <= 1'b0;
    end else begin
      dm_ctrl_status.commit_done <= pipe_valid_q[pipe_index(LLR_STAGE-1)] &&
          side_shared_q[SIDE_STAGES-1].commit_done;
    end
  end

  // Compaction and packing
  payload_t [LANES-1:0] packed_in;
  logic [LANES-1:0] llr_keep;
  logic [LANES-1:0][RANK_W-1:0] llr_skip;
  logic llr_valid;

  // LLR stage valid
  assign llr_valid = pipe_valid_q[pipe_index(LLR_STAGE)];

  // Blind symbols in quadrants 1 and 3 carry the magnitude levels of re on im
  // and the other way round.
  function automatic llr_symbol_t turn_back(llr_symbol_t fields, logic [1:0] format,
                                            logic odd);
    turn_back = fields;
    if (odd && (format == FMT_16QAM)) begin
      turn_back[1] = fields[3];
      turn_back[3] = fields[1];
    end else if (odd && (format == FMT_64QAM)) begin
      turn_back[1] = fields[4];
      turn_back[2] = fields[5];
      turn_back[4] = fields[1];
      turn_back[5] = fields[2];
    end
  endfunction

  // Differential decoding helpers
  function automatic logic [MAGNITUDE_W-1:0] field_magnitude(llr_t field);
    logic [LLR_W-1:0] magnitude;
    magnitude = (field < 0) ? LLR_W'(-field) : LLR_W'(field);
    return (magnitude > LLR_W'(MAGNITUDE_MAX)) ? MAGNITUDE_W'(MAGNITUDE_MAX)
                                               : magnitude[MAGNITUDE_W-1:0];
  endfunction

  function automatic differential_t differential(llr_symbol_t fields, logic [1:0] format,
                                                 logic [1:0] quadrant);
    logic [MAGNITUDE_W-1:0] re;
    logic [MAGNITUDE_W-1:0] im;
    re = field_magnitude(fields[0]);
    im = field_magnitude(fields[sign_im_field(format)]);
    differential.quadrant = quadrant;
    differential.magnitude = (re < im) ? re : im;
  endfunction

  // Packer inputs per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_payload
    logic blind;

    assign blind = llr_lane[lane].blind;
    assign packed_in[lane] = '{
            x: turn_back(llr_x[lane], llr_lane[lane].format,
                         blind && llr_lane[lane].quadrant_x[0]),
            y: turn_back(llr_y[lane], llr_lane[lane].format,
                         blind && llr_lane[lane].quadrant_y[0]),
            damaged: llr_lane[lane].damaged,
            start: llr_lane[lane].start,
            blind: blind,
            format: llr_lane[lane].format,
            differential_x: differential(llr_x[lane], llr_lane[lane].format,
                                         llr_lane[lane].quadrant_x),
            differential_y: differential(llr_y[lane], llr_lane[lane].format,
                                         llr_lane[lane].quadrant_y)
        };
    assign llr_keep[lane] = llr_lane[lane].payload;
    assign llr_skip[lane] = llr_lane[lane].skip;
  end

  // Compaction and packing
  fd_demapper_pack u_pack (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (llr_valid),
      .in_keep        (llr_keep),
      .in_skip        (llr_skip),
      .in_count       (side_shared_q[SIDE_STAGES].count),
      .in_payload     (packed_in),
      .in_flush       (side_shared_q[SIDE_STAGES].flush),
      .in_unlocked    (side_shared_q[SIDE_STAGES].unlocked),
      .in_drop        (side_shared_q[SIDE_STAGES].drop),
      .out_valid      (dm_fec_valid),
      .out_llr        (dm_fec_llr),
      .out_lane_mask  (dm_fec_lane_mask),
      .out_frame_start(dm_fec_frame_start),
      .out_start_lane (dm_fec_start_lane),
      .out_damaged    (dm_fec_damaged),
      .out_frame_pulse(dm_ctrl_status.frame_out)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // The mask, PRBS and noise pipelines run in step with the block, which the checker asserts.
  logic unused_valids;
  assign unused_valids = mask_valid ^ prbs_x_valid ^ prbs_y_valid ^ noise_valid[0] ^ noise_valid[1];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
