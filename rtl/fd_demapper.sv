// Demapper. Each valid block goes through the frame masks, the noise
// estimate and gains of both polarizations, and the per-lane LLRs, and its
// payload symbols are then compacted and packed into full FEC words. The
// block also carries its damaged bits, its frame start, its flush request
// and the commit-done mark down the pipeline.
module fd_demapper
  import fd_pkg::*;
  import fd_demapper_pkg::*;
(
    input  logic                       clk,
    // The synchronized reset also loads the configuration copies as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       cpr_dm_valid,
    input  symbol_block_t              cpr_dm_block,
    /* verilator lint_off UNUSEDSIGNAL */
    // The demapper does not need the sequence number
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

  localparam int COPIES = 2;
  localparam int MASK_LAT = 5;
  // Stage numbers counted from the input registers
  localparam int ALIGN_STAGE = 1 + MASK_LAT;
  localparam int SYMBOL_STAGE = ALIGN_STAGE + 11;
  localparam int LLR_STAGE = SYMBOL_STAGE + 2;
  localparam int LINE_DEPTH = SYMBOL_STAGE - ALIGN_STAGE + 2;
  localparam int LINE_ADDR_W = $clog2(LINE_DEPTH);
  localparam int PAYLOAD_START = HEADER_LEN + 1;

  typedef logic [LINE_ADDR_W-1:0] line_addr_t;

  function automatic line_addr_t line_next(line_addr_t address);
    return (address == line_addr_t'(LINE_DEPTH - 1)) ? '0 : address + line_addr_t'(1);
  endfunction

  // Configuration copies
  frame_cfg_t [COPIES-1:0] copy_q;

  // Both copies follow the active configuration while reset is held
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_q <= {COPIES{ctrl_dm_frame_cfg}};
    end else if (cpr_dm_valid && cpr_dm_tag.commit) begin
      copy_q[cpr_dm_frame.cfg_epoch] <= ctrl_dm_frame_cfg;
    end
  end

  // Block state: lock history, damaged frame, commit arming
  logic lock_previous_q;
  logic damaged_q;
  logic armed_q;
  logic armed_epoch_q;
  logic [LANES-1:0] lane_damaged;
  logic [LANES-1:0] lane_start;
  logic damaged_next;
  logic flush;
  logic commit_here;
  logic armed;
  logic armed_epoch;

  always_comb begin
    logic frame_damaged;
    logic [INDEX_W:0] frame_index;

    // A frame index 0 on lane 0 starts a clean frame before the drop applies
    frame_damaged = ((cpr_dm_frame.index == '0) ? 1'b0 : damaged_q) || cpr_dm_tag.drop;
    damaged_next = frame_damaged;
    lane_damaged = '0;
    lane_start = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      frame_index = {1'b0, cpr_dm_frame.index} + (INDEX_W + 1)'(lane);
      if (frame_index[INDEX_W]) begin
        damaged_next = 1'b0;
      end else begin
        lane_damaged[lane] = frame_damaged;
      end
      lane_start[lane] = frame_index[INDEX_W-1:0] == INDEX_W'(PAYLOAD_START);
    end
    if (!cpr_dm_frame.lock) begin
      damaged_next = 1'b0;
      lane_damaged = '0;
    end

    flush = !cpr_dm_frame.lock && lock_previous_q;

    armed = cpr_dm_tag.commit || armed_q;
    armed_epoch = cpr_dm_tag.commit ? cpr_dm_frame.cfg_epoch : armed_epoch_q;
    commit_here = armed && (cpr_dm_frame.epoch[0] == armed_epoch);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_previous_q <= 1'b0;
      damaged_q <= 1'b0;
      armed_q <= 1'b0;
      armed_epoch_q <= 1'b0;
    end else if (cpr_dm_valid) begin
      lock_previous_q <= cpr_dm_frame.lock;
      damaged_q <= damaged_next;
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

  typedef struct packed {
    input_t base;
    copy_fields_t [COPIES-1:0] copy;
    logic [3:0] noise_shift;
  } align_t;

  logic   in_valid_q;
  input_t in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= cpr_dm_valid;
    end
  end

  // The copies are read one cycle later, after a marked block has loaded its copy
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

  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      copy_fields[copy].format = copy_q[copy].format;
      copy_fields[copy].llr_shift = copy_q[copy].llr_shift;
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
  // The demapper needs no header groups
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
  align_t align_q[MASK_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_valid_q <= '0;
    end else begin
      align_valid_q <= {align_valid_q[MASK_LAT-2:0], in_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      align_q[0] <= '{
          base: in_q,
          copy: copy_fields,
          noise_shift: copy_q[in_q.frame.epoch[0]].noise_shift
      };
    end
    for (int stage = 1; stage < MASK_LAT; stage++) begin
      if (align_valid_q[stage-1]) begin
        align_q[stage] <= align_q[stage-1];
      end
    end
  end

  logic aligned_valid;
  align_t aligned;
  logic [LANES-1:0] known_pilot;
  logic [LANES-1:0] payload;

  assign aligned_valid = align_valid_q[MASK_LAT-1];
  assign aligned = align_q[MASK_LAT-1];
  assign known_pilot = {LANES{aligned.base.frame.lock}} & pilot;
  assign payload = {LANES{aligned.base.frame.lock}} & ~header & ~pilot;

  // Noise power and gains
  logic gain_x_valid;
  logic gain_y_valid;
  logic [COPIES-1:0][COPIES-1:0][GAIN_W-1:0] gain;
  logic [COPIES-1:0][COPIES-1:0][GAIN_W+9:0] outer_gain;

  fd_demapper_noise u_noise_x (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (aligned_valid),
      .in_pilot      (known_pilot),
      .in_symbol     (aligned.base.block.x),
      .in_bit_re     (bit_x_re),
      .in_bit_im     (bit_x_im),
      .in_noise_shift(aligned.noise_shift),
      .in_copy       (aligned.copy),
      .gain_valid    (gain_x_valid),
      .gain          (gain[0]),
      .outer_gain    (outer_gain[0])
  );

  fd_demapper_noise u_noise_y (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (aligned_valid),
      .in_pilot      (known_pilot),
      .in_symbol     (aligned.base.block.y),
      .in_bit_re     (bit_y_re),
      .in_bit_im     (bit_y_im),
      .in_noise_shift(aligned.noise_shift),
      .in_copy       (aligned.copy),
      .gain_valid    (gain_y_valid),
      .gain          (gain[1]),
      .outer_gain    (outer_gain[1])
  );

  // Delay line of the symbols and their sideband up to the LLR stage
  line_addr_t write_addr_q;
  line_addr_t read_addr_q;

  // Sideband from the aligned stage to the LLR stage
  typedef struct packed {
    frame_tag_t frame;
    logic drop;
    logic flush;
    logic commit_done;
    logic [LANES-1:0] damaged;
    logic [LANES-1:0] start;
    logic [LANES-1:0] payload;
    copy_fields_t [COPIES-1:0] copy;
  } side_t;

  typedef struct packed {
    symbol_block_t block;
    side_t side;
  } line_word_t;

  localparam int SIDE_STAGES = LLR_STAGE - ALIGN_STAGE;
  localparam int AT_SYMBOL = SYMBOL_STAGE - ALIGN_STAGE - 1;

  logic [SIDE_STAGES-1:0] side_valid_q;
  side_t side_q[AT_SYMBOL:SIDE_STAGES-1];
  line_word_t line_write;
  line_word_t line_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= '0;
      write_addr_q <= '0;
      read_addr_q  <= '0;
    end else begin
      side_valid_q <= {side_valid_q[SIDE_STAGES-2:0], aligned_valid};
      if (aligned_valid) begin
        write_addr_q <= line_next(write_addr_q);
      end
      if (side_valid_q[AT_SYMBOL-1]) begin
        read_addr_q <= line_next(read_addr_q);
      end
    end
  end

  assign line_write = '{
          block: aligned.base.block,
          side: '{
              frame: aligned.base.frame,
              drop: aligned.base.drop,
              flush: aligned.base.flush,
              commit_done: aligned.base.commit_done,
              damaged: aligned.base.damaged,
              start: aligned.base.start & payload,
              payload: payload,
              copy: aligned.copy
          }
      };

  fd_ram_1r1w #(
      .WIDTH($bits(line_word_t)),
      .DEPTH(LINE_DEPTH)
  ) u_line (
      .clk         (clk),
      .write_enable(aligned_valid),
      .write_addr  (write_addr_q),
      .write_data  (line_write),
      .read_enable (side_valid_q[AT_SYMBOL-1]),
      .read_addr   (read_addr_q),
      .read_data   (line_data)
  );

  assign side_q[AT_SYMBOL] = line_data.side;

  always_ff @(posedge clk) begin
    for (int stage = AT_SYMBOL + 1; stage < SIDE_STAGES; stage++) begin
      if (side_valid_q[stage-1]) begin
        side_q[stage] <= side_q[stage-1];
      end
    end
  end

  // LLRs

  llr_vec_t llr_x;
  llr_vec_t llr_y;
  logic [COPIES-1:0][1:0] copy_format;

  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      copy_format[copy] = side_q[AT_SYMBOL].copy[copy].format;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    fd_demapper_lane u_lane (
        .clk          (clk),
        .stage_valid  (side_valid_q[AT_SYMBOL+1:AT_SYMBOL]),
        .in_symbol_x  (line_data.block.x[lane]),
        .in_symbol_y  (line_data.block.y[lane]),
        .in_copy      (side_q[AT_SYMBOL].frame.epoch[lane]),
        .in_format    (copy_format),
        .in_gain      (gain),
        .in_outer_gain(outer_gain),
        .out_llr_x    (llr_x[lane]),
        .out_llr_y    (llr_y[lane])
    );
  end

  // Commit done when the first new-copy block leaves the LLR stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_ctrl_status.commit_done <= 1'b0;
    end else begin
      dm_ctrl_status.commit_done <= side_valid_q[AT_SYMBOL+1] && side_q[AT_SYMBOL+1].commit_done;
    end
  end

  // Compaction and packing
  payload_t [LANES-1:0] packed_in;
  /* verilator lint_off UNUSEDSIGNAL */
  // The frame tag, copies and commit mark were used at earlier stages
  side_t llr_side;
  /* verilator lint_on UNUSEDSIGNAL */

  assign llr_side = side_q[SIDE_STAGES-1];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_payload
    assign packed_in[lane] = '{
            x: llr_x[lane],
            y: llr_y[lane],
            damaged: llr_side.damaged[lane],
            start: llr_side.start[lane]
        };
  end

  fd_demapper_pack u_pack (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (side_valid_q[SIDE_STAGES-1]),
      .in_keep        (llr_side.payload),
      .in_payload     (packed_in),
      .in_flush       (llr_side.flush),
      .in_drop        (llr_side.drop),
      .out_valid      (dm_fec_valid),
      .out_llr        (dm_fec_llr),
      .out_lane_mask  (dm_fec_lane_mask),
      .out_frame_start(dm_fec_frame_start),
      .out_start_lane (dm_fec_start_lane),
      .out_damaged    (dm_fec_damaged),
      .out_frame_pulse(dm_ctrl_status.frame_out)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // The parallel mask, PRBS and gain pipelines run in step with the block
  logic unused_valids;
  assign unused_valids = mask_valid ^ prbs_x_valid ^ prbs_y_valid ^ gain_x_valid ^ gain_y_valid;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
