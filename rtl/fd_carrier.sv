// Carrier phase recovery. Each block goes into a delay line and through the
// reference path, which pushes its reference phases into a queue. Once block m
// has pushed, block m - K_f leaves the delay line with its pilot phases and
// runs through the phase search, the ML stages and the unwrapping. Finished
// blocks wait in the back until the reference after each symbol has been
// checked, and block m - K leaves with its slips corrected.
module fd_carrier
  import fd_pkg::*;
  import fd_carrier_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          fs_cpr_valid,
    input  symbol_block_t fs_cpr_block,
    input  block_tag_t    fs_cpr_tag,
    input  nco_tag_t      fs_cpr_nco,
    input  frame_tag_t    fs_cpr_frame,
    input  frame_cfg_t    ctrl_cpr_frame_cfg,
    output logic          cpr_dm_valid,
    output symbol_block_t cpr_dm_block,
    output block_tag_t    cpr_dm_tag,
    output frame_tag_t    cpr_dm_frame,
    output error_fb_t     cpr_eq_error,
    output freq_fb_t      cpr_foe_freq,
    output cpr_status_t   cpr_ctrl_status,
    output pilot_refs_t   cpr_pm_pilots
);

  localparam int COPIES = 2;
  localparam int SYMBOL_READ_STAGE = 8;
  localparam int FRONT_STAGE = 10;
  localparam int LANE_FIRST_STAGE = 3;
  localparam int FREQ_STAGE = 4;
  localparam int FINAL_STAGE = FRONT_STAGE + FRONT_LAT;
  localparam int FINISHED_STAGE = FINAL_STAGE + OUTPUT_LAT + 1;
  // A block is written MASK_LAT after entry, and its symbols are read
  // REFS_LAT + SYMBOL_READ_STAGE cycles after block m + K_f is written. We add
  // one spare entry.
  localparam int LINE_DEPTH = CPR_FRONT_BLOCKS + REFS_LAT + SYMBOL_READ_STAGE + 1;
  localparam int LINE_ADDR_W = $clog2(LINE_DEPTH);
  // Tags are read when the block is finished, K blocks and the pipeline later.
  // A tag written in the cycle of a read needs its own entry, because the read
  // frees its entry only at the end of that cycle.
  localparam int TAG_DEPTH = CPR_LOOKAHEAD_BLOCKS + REFS_LAT + FINISHED_STAGE + 2;
  localparam int TAG_ADDR_W = $clog2(TAG_DEPTH);
  localparam int LOOKAHEAD_W = $clog2(CPR_FRONT_BLOCKS + 1);
  localparam int HALO_COUNT_W = $clog2(CPR_HALO_BLOCKS + 1);
  localparam int BACK_COUNT_W = $clog2(CPR_BACK_BLOCKS + 1);

  // Delay line addressing
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;

  function automatic line_addr_t next_line(line_addr_t address);
    return (address == line_addr_t'(LINE_DEPTH - 1)) ? '0 : address + line_addr_t'(1);
  endfunction

  // Configuration copies
  frame_cfg_t [COPIES-1:0] copy_q;

  fd_cfg_copy #(
      .WIDTH ($bits(frame_cfg_t)),
      .COPIES(COPIES)
  ) u_cfg_copy (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (fs_cpr_valid && fs_cpr_tag.commit),
      .load_index(fs_cpr_frame.cfg_epoch),
      .active_cfg(ctrl_cpr_frame_cfg),
      .copy_cfg  (copy_q)
  );

  // Input registers
  logic in_valid_q;
  symbol_block_t in_block_q;
  block_tag_t in_tag_q;
  nco_tag_t in_nco_q;
  frame_tag_t in_frame_q;

  // Input register valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= fs_cpr_valid;
    end
  end

  // Input register
  always_ff @(posedge clk) begin
    if (fs_cpr_valid) begin
      in_block_q <= fs_cpr_block;
      in_tag_q   <= fs_cpr_tag;
      in_nco_q   <= fs_cpr_nco;
      in_frame_q <= fs_cpr_frame;
    end
  end

  // Per-lane and per-copy configuration
  logic [COPIES-1:0][SPACING_W-1:0] copy_spacing;
  logic [COPIES-1:0][PRBS_W-1:0] copy_seed_x;
  logic [COPIES-1:0][PRBS_W-1:0] copy_seed_y;
  logic [LANES-1:0][1:0] lane_format;
  logic [LANES-1:0][1:0] lane_avg_m;
  logic [LANES-1:0] lane_blind;
  lane_shape_t [LANES-1:0] lane_shape;

  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      copy_spacing[copy] = copy_q[copy].spacing;
      copy_seed_x[copy]  = copy_q[copy].seed_x;
      copy_seed_y[copy]  = copy_q[copy].seed_y;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      lane_format[lane] = copy_q[in_frame_q.epoch[lane]].format;
      lane_avg_m[lane]  = copy_q[in_frame_q.epoch[lane]].avg_m;
      lane_blind[lane]  = copy_q[in_frame_q.epoch[lane]].blind;
      lane_shape[lane] = '{
          window_n: copy_q[in_frame_q.epoch[lane]].window_n,
          triangular: copy_q[in_frame_q.epoch[lane]].triangular,
          bps_16: copy_q[in_frame_q.epoch[lane]].bps_16,
          stages: (copy_q[in_frame_q.epoch[lane]].ml_stages > 2'(ML_STAGES_MAX)) ?
              2'(ML_STAGES_MAX) : copy_q[in_frame_q.epoch[lane]].ml_stages
      };
    end
  end

  // Masks and known bits
  logic mask_valid;
  logic prbs_x_valid;
  logic prbs_y_valid;
  logic [LANES-1:0] header;
  logic [LANES-1:0] group_end;
  logic [LANES-1:0] pilot;
  logic [LANES-1:0] bit_x_re;
  logic [LANES-1:0] bit_x_im;
  logic [LANES-1:0] bit_y_re;
  logic [LANES-1:0] bit_y_im;

  // Frame masks
  fd_frame_mask u_mask (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid_q),
      .in_index     (in_frame_q.index),
      .in_epoch     (in_frame_q.epoch),
      .in_spacing   (copy_spacing),
      .out_valid    (mask_valid),
      .out_header   (header),
      .out_group_end(group_end),
      .out_pilot    (pilot)
  );

  // Known symbol PRBS
  fd_prbs_lanes u_prbs_x (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid_q),
      .in_index  (in_frame_q.index),
      .in_epoch  (in_frame_q.epoch),
      .in_seed   (copy_seed_x),
      .out_valid (prbs_x_valid),
      .out_bit_re(bit_x_re),
      .out_bit_im(bit_x_im)
  );

  fd_prbs_lanes u_prbs_y (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid_q),
      .in_index  (in_frame_q.index),
      .in_epoch  (in_frame_q.epoch),
      .in_seed   (copy_seed_y),
      .out_valid (prbs_y_valid),
      .out_bit_re(bit_y_re),
      .out_bit_im(bit_y_im)
  );

  // Block alongside the masks
  typedef struct packed {
    symbol_block_t block;
    block_tag_t tag;
    nco_tag_t nco;
    frame_tag_t frame;
    logic [LANES-1:0][1:0] format;
    logic [LANES-1:0][1:0] avg_m;
    logic [LANES-1:0] blind;
    lane_shape_t [LANES-1:0] shape;
  } aligned_t;

  // Alignment with masks
  logic [MASK_LAT-1:0] align_valid_q;
  aligned_t align_q[MASK_LAT];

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
          block: in_block_q,
          tag: in_tag_q,
          nco: in_nco_q,
          frame: in_frame_q,
          format: lane_format,
          avg_m: lane_avg_m,
          blind: lane_blind,
          shape: lane_shape
      };
    end
    for (int stage = 1; stage < MASK_LAT; stage++) begin
      if (align_valid_q[stage-1]) begin
        align_q[stage] <= align_q[stage-1];
      end
    end
  end

  // Locked block known lanes
  logic aligned_valid;
  aligned_t aligned;
  logic aligned_lock;
  logic [LANES-1:0] known;
  logic [LANES-1:0] known_group_end;
  logic [LANES-1:0] known_pilot;
  logic [LANES-1:0] header_anchor;
  known_bits_t [LANES-1:0] known_x;
  known_bits_t [LANES-1:0] known_y;

  // Aligned block
  assign aligned_valid = align_valid_q[MASK_LAT-1];
  assign aligned = align_q[MASK_LAT-1];
  assign aligned_lock = aligned.frame.lock;
  assign known = {LANES{aligned_lock}} & (header | pilot);

  // Blind lanes give no reference, and the first header symbol anchors the count.
  assign known_group_end = {LANES{aligned_lock}} & group_end & ~aligned.blind;
  assign known_pilot = {LANES{aligned_lock}} & pilot & ~aligned.blind;

  // Blind header anchors
  logic [LANES-1:0] frame_zero;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_anchor
    assign frame_zero[lane] = aligned.frame.index == INDEX_W'(-lane);
    assign header_anchor[lane] = aligned_lock && aligned.blind[lane] && frame_zero[lane];
  end

  // Blind bit changes. A lane in pilot mode after a blind lane starts a
  // reference interval, and the header references of its frame are not checked.
  logic last_blind_q;
  logic zero_restart_q;
  logic [LANES-1:0] restart;
  logic [LANES-1:0] zero_seen;
  logic [LANES-1:0] unchecked;
  logic zero_restart;
  logic refs_lock;

  always_comb begin
    logic seen;
    seen = 1'b0;
    zero_restart = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      restart[lane] = aligned_lock && !aligned.blind[lane]
          && ((lane == 0) ? last_blind_q : aligned.blind[(lane==0)?0 : lane-1]);
      seen = seen || frame_zero[lane];
      zero_seen[lane] = seen;
      zero_restart = zero_restart || (frame_zero[lane] && restart[lane]);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      unchecked[lane] = known_group_end[lane] && (zero_seen[lane] ? zero_restart : zero_restart_q);
    end
  end

  // Last lane mode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_blind_q <= 1'b0;
      zero_restart_q <= 1'b0;
    end else if (aligned_valid) begin
      last_blind_q <= aligned_lock && aligned.blind[LANES-1];
      if (!aligned_lock) begin
        zero_restart_q <= 1'b0;
      end else if (|frame_zero) begin
        zero_restart_q <= zero_restart;
      end
    end
  end

  // A block of blind lanes ends a reference interval like an unlocked block.
  assign refs_lock = aligned_lock && !(&aligned.blind);

  // Known symbol pairs
  for (genvar lane = 0; lane < LANES; lane++) begin : g_known
    assign known_x[lane] = '{re: bit_x_re[lane], im: bit_x_im[lane]};
    assign known_y[lane] = '{re: bit_y_re[lane], im: bit_y_im[lane]};
  end

  // Reference path
  logic refs_valid;
  logic [REF_COUNT_W-1:0] refs_count;
  phase_entry_t [REFS:0] refs_entry;

  fd_carrier_refs u_refs (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (aligned_valid),
      .in_lock     (refs_lock),
      .in_index    (aligned.frame.index),
      .in_block    (aligned.block),
      .in_known    (known),
      .in_known_x  (known_x),
      .in_known_y  (known_y),
      .in_group_end(known_group_end),
      .in_pilot    (known_pilot),
      .in_avg_m    (aligned.avg_m),
      .out_valid   (refs_valid),
      .out_count   (refs_count),
      .out_entry   (refs_entry)
  );

  // Delay line
  line_addr_t write_addr_q;
  control_word_t control_write;
  symbol_word_t symbol_write;

  // Delay line words
  assign control_write = '{
          tag: aligned.tag,
          nco: aligned.nco,
          frame: aligned.frame,
          ref_mask: known_group_end | known_pilot,
          blind: aligned.blind
      };
  // Lock interval start
  logic previous_lock_q;

  assign symbol_write = '{
          frame: aligned.frame,
          block: aligned.block,
          format: aligned.format,
          known: known,
          known_x: known_x,
          known_y: known_y,
          shape: aligned.shape,
          ref_mask: known_group_end | known_pilot,
          blind: aligned.blind,
          anchor: header_anchor,
          restart: restart,
          unchecked: unchecked,
          start: aligned_lock && !previous_lock_q
      };

  // Delay line write address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q <= '0;
      previous_lock_q <= 1'b0;
    end else if (aligned_valid) begin
      write_addr_q <= next_line(write_addr_q);
      previous_lock_q <= aligned_lock;
    end
  end

  // Front entry after each push
  logic [LOOKAHEAD_W-1:0] pushed_blocks_q;
  logic control_read;
  line_addr_t read_addr_q;

  assign control_read = refs_valid && (pushed_blocks_q == LOOKAHEAD_W'(CPR_FRONT_BLOCKS));

  // Pushed block count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_blocks_q <= '0;
      read_addr_q <= '0;
    end else begin
      if (refs_valid && (pushed_blocks_q != LOOKAHEAD_W'(CPR_FRONT_BLOCKS))) begin
        pushed_blocks_q <= pushed_blocks_q + LOOKAHEAD_W'(1);
      end
      if (control_read) begin
        read_addr_q <= next_line(read_addr_q);
      end
    end
  end

  control_word_t control_read_data;
  symbol_word_t symbol_read_data;
  logic symbol_read;
  line_addr_t symbol_read_addr;

  // Control word line
  fd_ram_1r1w #(
      .WIDTH($bits(control_word_t)),
      .DEPTH(LINE_DEPTH)
  ) u_control_line (
      .clk         (clk),
      .write_enable(aligned_valid),
      .write_addr  (write_addr_q),
      .write_data  (control_write),
      .read_enable (control_read),
      .read_addr   (read_addr_q),
      .read_data   (control_read_data)
  );

  // Symbol word line
  fd_ram_1r1w #(
      .WIDTH($bits(symbol_word_t)),
      .DEPTH(LINE_DEPTH)
  ) u_symbol_line (
      .clk         (clk),
      .write_enable(aligned_valid),
      .write_addr  (write_addr_q),
      .write_data  (symbol_write),
      .read_enable (symbol_read),
      .read_addr   (symbol_read_addr),
      .read_data   (symbol_read_data)
  );

  // Symbol path sideband. Stage s holds the block s cycles after the control
  // read. The tag and frame tag come back with the symbols, so only the early
  // fields travel in flops.
  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    nco_tag_t           nco;
    logic [INDEX_W-1:0] index;
    logic [LANES-1:0]   blind;
    line_addr_t         address;
  } early_t;

  typedef struct packed {
    logic lock;
    logic start;
    logic [LANES-1:0][1:0] format;
    logic [LANES-1:0] known;
    known_bits_t [LANES-1:0] known_x;
    known_bits_t [LANES-1:0] known_y;
    lane_shape_t [LANES-1:0] shape;
    logic [LANES-1:0] ref_mask;
    logic [LANES-1:0] blind;
    logic [LANES-1:0] anchor;
    logic [LANES-1:0] restart;
    logic [LANES-1:0] unchecked;
    symbol_block_t block;
  } late_t;

  // Symbol path side stages
  logic [FRONT_STAGE:0] side_valid_q;
  early_t early_q[SYMBOL_READ_STAGE];
  late_t late_q[SYMBOL_READ_STAGE:FRONT_STAGE];
  line_addr_t read_addr_q0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[FRONT_STAGE-1:0], control_read};
    end
  end

  // Lane valid copies. Every group of eight lanes has its own pipeline, so
  // one flop enables one group's lane registers. The synthesis flow keeps
  // every *_replica_q flop apart.
  localparam int GROUP_LANES = 8;
  localparam int GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;

  logic [GROUPS-1:0][FRONT_STAGE-1:LANE_FIRST_STAGE] lane_valid_replica_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_replica_q <= '0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        lane_valid_replica_q[group] <= {
          lane_valid_replica_q[group][FRONT_STAGE-2:LANE_FIRST_STAGE], side_valid_q[LANE_FIRST_STAGE-1]
        };
      end
    end
  end

  // Delay line read address
  always_ff @(posedge clk) begin
    if (control_read) begin
      read_addr_q0 <= read_addr_q;
    end
  end

  // Early side fields
  always_comb begin
    early_q[0] = '{
        seq: control_read_data.tag.seq,
        nco: control_read_data.nco,
        index: control_read_data.frame.index,
        blind: control_read_data.blind,
        address: read_addr_q0
    };
    late_q[SYMBOL_READ_STAGE] = '{
        lock: symbol_read_data.frame.lock,
        start: symbol_read_data.start,
        format: symbol_read_data.format,
        known: symbol_read_data.known,
        known_x: symbol_read_data.known_x,
        known_y: symbol_read_data.known_y,
        shape: symbol_read_data.shape,
        ref_mask: symbol_read_data.ref_mask,
        blind: symbol_read_data.blind,
        anchor: symbol_read_data.anchor,
        restart: symbol_read_data.restart,
        unchecked: symbol_read_data.unchecked,
        block: symbol_read_data.block
    };
  end

  // Early side pipeline
  for (genvar stage = 1; stage < SYMBOL_READ_STAGE; stage++) begin : g_early
    always_ff @(posedge clk) begin
      if (side_valid_q[stage-1]) begin
        early_q[stage] <= early_q[stage-1];
      end
    end
  end

  // Late side pipeline
  for (genvar stage = SYMBOL_READ_STAGE + 1; stage <= FRONT_STAGE; stage++) begin : g_late
    always_ff @(posedge clk) begin
      if (side_valid_q[stage-1]) begin
        late_q[stage] <= late_q[stage-1];
      end
    end
  end

  // Symbol word read
  assign symbol_read = side_valid_q[SYMBOL_READ_STAGE-1];
  assign symbol_read_addr = early_q[SYMBOL_READ_STAGE-1].address;

  // Phase queue and segments
  logic [QUEUE_COUNT_W-1:0] queue_count;
  phase_entry_t [REFS:0] queue_head;
  logic pop_valid;
  logic [REF_COUNT_W-1:0] pop_count;
  logic segment_valid;
  segment_t [LANES-1:0] segment;
  logic [LANES-1:0][1:0] quarter_x;
  logic [LANES-1:0][1:0] quarter_y;
  logic [LANES-1:0] turned_x;
  logic [LANES-1:0] turned_y;
  logic freq_valid;
  logic signed [FREQ_SUM_W-1:0] pilot_sum;

  // Phase queue
  fd_carrier_queue u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(refs_valid),
      .push_count(refs_count),
      .push_entry(refs_entry),
      .pop_valid (pop_valid),
      .pop_count (pop_count),
      .count     (queue_count),
      .head      (queue_head)
  );

  // Segments and pilot frequency sum. Blocks of blind lanes have no references.
  fd_carrier_phase u_phase (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (side_valid_q[0]),
      .in_lock      (control_read_data.frame.lock && !(&control_read_data.blind)),
      .in_ref_mask  (control_read_data.ref_mask),
      .queue_count  (queue_count),
      .queue_head   (queue_head),
      .pop_valid    (pop_valid),
      .pop_count    (pop_count),
      .out_valid    (segment_valid),
      .out_segment  (segment),
      .out_quarter_x(quarter_x),
      .out_quarter_y(quarter_y),
      .out_turned_x (turned_x),
      .out_turned_y (turned_y),
      .freq_valid   (freq_valid),
      .freq_sum     (pilot_sum)
  );

  // Pilot stage lanes
  cplx_t [LANES-1:0] derotated_x;
  cplx_t [LANES-1:0] derotated_y;
  logic [LANES-1:0][PHASE_W-1:0] phase_x;
  logic [LANES-1:0][PHASE_W-1:0] phase_y;
  logic [LANES-1:0][PHASE_W-1:0] return_x;
  logic [LANES-1:0][PHASE_W-1:0] return_y;

  // Lane interval flags to the front
  typedef struct packed {
    logic half;
    logic [1:0] quarter_x;
    logic [1:0] quarter_y;
    logic turned_x;
    logic turned_y;
  } interval_lane_t;

  interval_lane_t [LANES-1:0] interval_lane;
  interval_lane_t [LANES-1:0] interval_front;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [INDEX_W-1:0] lane_index;
    logic [INDEX_W-1:0] distance;
    logic [PHASE_W-1:0] nco_offset_q;
    segment_t lane_segment;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the top bits of the lane offset reach the 16-bit phase.
    logic [  NCO_W-1:0] nco_offset;
    /* verilator lint_on UNUSEDSIGNAL */

    assign lane_index = early_q[LANE_FIRST_STAGE].index + INDEX_W'(lane);
    assign nco_offset = NCO_W'(lane) * early_q[LANE_FIRST_STAGE].nco.freq;

    // A blind lane has pilot phase 0, also next to lanes in pilot mode.
    assign lane_segment = early_q[LANE_FIRST_STAGE].blind[lane] ? '0 : segment[lane];

    // Half of the interval nearer to the next reference
    assign distance = lane_index - segment[lane].position;
    assign interval_lane[lane] = '{
            half: (segment[lane].gap != '0)
                && ({distance, 1'b0} >= (INDEX_W + 1)'(segment[lane].gap)),
            quarter_x: quarter_x[lane],
            quarter_y: quarter_y[lane],
            turned_x: turned_x[lane],
            turned_y: turned_y[lane]
        };

    always_ff @(posedge clk) begin
      if (lane_valid_replica_q[lane/GROUP_LANES][LANE_FIRST_STAGE]) begin
        nco_offset_q <= nco_offset[NCO_W-1-:PHASE_W];
      end
    end

    fd_carrier_lane u_lane (
        .clk          (clk),
        .stage_valid  (lane_valid_replica_q[lane/GROUP_LANES]),
        .in_segment   (lane_segment),
        .in_lane_index(lane_index),
        .in_nco_phase (early_q[LANE_FIRST_STAGE].nco.phase),
        .in_nco_offset(nco_offset_q),
        .in_symbol_x  (symbol_read_data.block.x[lane]),
        .in_symbol_y  (symbol_read_data.block.y[lane]),
        .out_symbol_x (derotated_x[lane]),
        .out_symbol_y (derotated_y[lane]),
        .out_phase_x  (phase_x[lane]),
        .out_phase_y  (phase_y[lane]),
        .out_return_x (return_x[lane]),
        .out_return_y (return_y[lane])
    );
  end

  // Interval flags to the front stage
  fd_carrier_delay #(
      .WIDTH (LANES * $bits(interval_lane_t)),
      .CYCLES(FRONT_STAGE - LANE_FIRST_STAGE)
  ) u_interval_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (interval_lane),
      .out_data(interval_front)
  );

  // Search, ML and unwrapping
  lane_info_t [LANES-1:0] front_info;
  final_lane_t [LANES-1:0] final_lane;
  late_t front_side;

  assign front_side = late_q[FRONT_STAGE];

  // A blind known lane takes the QPSK grid decision for its error.
  logic [LANES-1:0] blind_known;

  assign blind_known = front_side.known & front_side.blind;

  // Front lane information
  for (genvar lane = 0; lane < LANES; lane++) begin : g_front_lane
    assign front_info[lane] = '{
            symbol_x: derotated_x[lane],
            symbol_y: derotated_y[lane],
            grid: front_side.known[lane] ? 2'(FMT_QPSK) : front_side.format[lane],
            lock: front_side.lock,
            shape: front_side.shape[lane],
            ref_lane: front_side.ref_mask[lane],
            start: (lane == 0) && front_side.start,
            anchor: front_side.anchor[lane],
            known_x: front_side.known_x[lane],
            known_y: front_side.known_y[lane],
            blind: front_side.blind[lane],
            restart: front_side.restart[lane],
            unchecked: front_side.unchecked[lane],
            half: interval_front[lane].half,
            quarter_x: interval_front[lane].quarter_x,
            quarter_y: interval_front[lane].quarter_y,
            turned_x: interval_front[lane].turned_x,
            turned_y: interval_front[lane].turned_y
        };
    assign final_lane[lane] = '{
            symbol_x: front_side.block.x[lane],
            symbol_y: front_side.block.y[lane],
            phase_x: phase_x[lane],
            phase_y: phase_y[lane],
            return_x: return_x[lane],
            return_y: return_y[lane],
            format: blind_known[lane] ? 2'(FMT_QPSK) : front_side.format[lane],
            known: front_side.known[lane] && !front_side.blind[lane],
            known_x: front_side.known_x[lane],
            known_y: front_side.known_y[lane],
            lock: front_side.lock
        };
  end

  logic front_valid;
  logic [POSITION_W-1:0] front_position;
  unwrap_lane_t [LANES-1:0] unwrap_x;
  unwrap_lane_t [LANES-1:0] unwrap_y;
  logic signed [ADVANCE_SUM_W:0] advance_low;
  logic signed [ADVANCE_SUM_W:0] advance_high;

  // Phase search and unwrapping
  fd_carrier_front u_front (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (side_valid_q[FRONT_STAGE]),
      .in_info     (front_info),
      .out_valid   (front_valid),
      .out_position(front_position),
      .out_lane_x  (unwrap_x),
      .out_lane_y  (unwrap_y),
      .out_advance_low (advance_low),
      .out_advance_high(advance_high)
  );

  // Frequency sums of the finished block. The pilot sum of a front block waits
  // until its front output, then CPR_HALO_BLOCKS blocks until the block is
  // finished. The blind advances of a finished block lie in the upper lanes of
  // one front block and the lower lanes of the next.
  logic signed [FREQ_SUM_W-1:0] pilot_front;
  logic signed [FREQ_SUM_W-1:0] pilot_history_q[CPR_HALO_BLOCKS];
  logic signed [ADVANCE_SUM_W:0] advance_high_q;
  logic signed [FREQ_SUM_W-1:0] block_freq;
  logic signed [FREQ_SUM_W-1:0] finished_freq;

  fd_carrier_delay #(
      .WIDTH (FREQ_SUM_W),
      .CYCLES(FRONT_STAGE + FRONT_LAT - FREQ_STAGE)
  ) u_pilot_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (pilot_sum),
      .out_data(pilot_front)
  );

  // Pilot sums by front block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int block = 0; block < CPR_HALO_BLOCKS; block++) begin
        pilot_history_q[block] <= '0;
      end
      advance_high_q <= '0;
    end else if (front_valid) begin
      pilot_history_q[0] <= pilot_front;
      for (int block = 1; block < CPR_HALO_BLOCKS; block++) begin
        pilot_history_q[block] <= pilot_history_q[block-1];
      end
      advance_high_q <= advance_high;
    end
  end

  assign block_freq = pilot_history_q[CPR_HALO_BLOCKS-1] + FREQ_SUM_W'(advance_high_q)
      + FREQ_SUM_W'(advance_low);

  // Block sum to the finished block
  fd_carrier_delay #(
      .WIDTH (FREQ_SUM_W),
      .CYCLES(OUTPUT_LAT + 1)
  ) u_freq_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (block_freq),
      .out_data(finished_freq)
  );

  // Final lanes in offset frame
  final_lane_t [LANES-1:0] final_shifted;
  final_lane_t [LANES-1:0] final_aligned;
  /* verilator lint_off UNUSEDSIGNAL */
  // Final lanes on front valid
  logic final_shift_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Final lane shift
  fd_carrier_shift #(
      .WIDTH($bits(final_lane_t)),
      .SHIFT(HALO_MAX)
  ) u_final_shift (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (side_valid_q[FRONT_STAGE]),
      .in_data  (final_lane),
      .out_valid(final_shift_valid),
      .out_data (final_shifted)
  );

  // Final lane delay
  fd_carrier_delay #(
      .WIDTH (LANES * $bits(final_lane_t)),
      .CYCLES(FRONT_LAT - 1)
  ) u_final_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (final_shifted),
      .out_data(final_aligned)
  );

  // Output lanes. The decision error is taken before the slip correction.
  logic [OUTPUT_LAT:1] output_valid_q;
  logic [OUTPUT_LAT:0] output_valid;
  logic [POSITION_W-1:0] output_position;
  back_lane_t [LANES-1:0] output_lane;

  // Output stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_valid_q <= '0;
    end else begin
      output_valid_q <= {output_valid_q[OUTPUT_LAT-1:1], front_valid};
    end
  end

  assign output_valid = {output_valid_q, front_valid};

  // Output lane valid copies per group of eight lanes
  logic [GROUPS-1:0][OUTPUT_LAT-1:1] output_valid_replica_q;
  logic [GROUPS-1:0][OUTPUT_LAT-1:0] output_group_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_valid_replica_q <= '0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        output_valid_replica_q[group] <= {output_valid_replica_q[group][OUTPUT_LAT-2:1], front_valid};
      end
    end
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_output_valid
    assign output_group_valid[group] = {output_valid_replica_q[group], front_valid};
  end

  // Slip lanes to output
  slip_lane_t [LANES-1:0] slip_x_lanes;
  slip_lane_t [LANES-1:0] slip_y_lanes;
  slip_lane_t [LANES-1:0] slip_x_delayed;
  slip_lane_t [LANES-1:0] slip_y_delayed;

  // Slip lane delay
  fd_carrier_delay #(
      .WIDTH (POSITION_W + 2 * LANES * $bits(slip_lane_t)),
      .CYCLES(OUTPUT_LAT)
  ) u_slip_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({front_position, slip_x_lanes, slip_y_lanes}),
      .out_data({output_position, slip_x_delayed, slip_y_delayed})
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_output
    assign slip_x_lanes[lane] = '{
            correction: unwrap_x[lane].correction,
            slip: unwrap_x[lane].slip,
            turns: unwrap_x[lane].turns,
            crossing: unwrap_x[lane].crossing
        };
    assign slip_y_lanes[lane] = '{
            correction: unwrap_y[lane].correction,
            slip: unwrap_y[lane].slip,
            turns: unwrap_y[lane].turns,
            crossing: unwrap_y[lane].crossing
        };

    // Output lane
    fd_carrier_output_lane u_output (
        .clk         (clk),
        .stage_valid (output_group_valid[lane/GROUP_LANES]),
        .in_lock     (final_aligned[lane].lock),
        .in_symbol_x (final_aligned[lane].symbol_x),
        .in_symbol_y (final_aligned[lane].symbol_y),
        .in_phase_x  (final_aligned[lane].phase_x),
        .in_phase_y  (final_aligned[lane].phase_y),
        .in_offset_x (unwrap_x[lane].offset),
        .in_offset_y (unwrap_y[lane].offset),
        .in_count_x  (unwrap_x[lane].count),
        .in_count_y  (unwrap_y[lane].count),
        .in_return_x (final_aligned[lane].return_x),
        .in_return_y (final_aligned[lane].return_y),
        .in_format   (final_aligned[lane].format),
        .in_known    (final_aligned[lane].known),
        .in_known_x  (final_aligned[lane].known_x),
        .in_known_y  (final_aligned[lane].known_y),
        .out_symbol_x(output_lane[lane].symbol_x),
        .out_symbol_y(output_lane[lane].symbol_y),
        .out_error_x (output_lane[lane].error_x),
        .out_error_y (output_lane[lane].error_y)
    );

    assign output_lane[lane].slip_x = slip_x_delayed[lane];
    assign output_lane[lane].slip_y = slip_y_delayed[lane];
  end

  // Finished blocks
  logic finished_valid;
  back_lane_t [LANES-1:0] finished_lane;
  logic [POSITION_W-1:0] finished_position_q;
  logic [HALO_COUNT_W-1:0] halo_count_q;
  logic [BACK_COUNT_W-1:0] back_count_q;
  logic finished_write;
  logic back_read;

  // Realignment to input blocks
  fd_carrier_shift #(
      .WIDTH($bits(back_lane_t)),
      .SHIFT(CPR_REALIGN)
  ) u_realign (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (output_valid[OUTPUT_LAT]),
      .in_data  (output_lane),
      .out_valid(finished_valid),
      .out_data (finished_lane)
  );

  // Finished block position
  always_ff @(posedge clk) begin
    if (output_valid[OUTPUT_LAT]) begin
      finished_position_q <= output_position - POSITION_W'(CPR_REALIGN);
    end
  end

  // The first CPR_HALO_BLOCKS finished blocks lie before the first input block,
  // so they are not written.
  assign finished_write = finished_valid && (halo_count_q == HALO_COUNT_W'(CPR_HALO_BLOCKS));
  assign back_read = finished_write && (back_count_q == BACK_COUNT_W'(CPR_BACK_BLOCKS));

  // Halo count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halo_count_q <= '0;
      back_count_q <= '0;
    end else begin
      if (finished_valid && (halo_count_q != HALO_COUNT_W'(CPR_HALO_BLOCKS))) begin
        halo_count_q <= halo_count_q + HALO_COUNT_W'(1);
      end
      if (finished_write && (back_count_q != BACK_COUNT_W'(CPR_BACK_BLOCKS))) begin
        back_count_q <= back_count_q + BACK_COUNT_W'(1);
      end
    end
  end

  // Slip correction
  logic back_valid;
  logic signed [FREQ_SUM_W-1:0] back_freq;
  cplx_t [LANES-1:0] back_symbol_x;
  cplx_t [LANES-1:0] back_symbol_y;
  cplx_t [LANES-1:0] back_error_x;
  cplx_t [LANES-1:0] back_error_y;
  logic back_slip_x;
  logic back_slip_y;

  fd_carrier_back u_back (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (finished_write),
      .in_read     (back_read),
      .in_position (finished_position_q),
      .in_lane     (finished_lane),
      .in_freq     (finished_freq),
      .out_valid   (back_valid),
      .out_symbol_x(back_symbol_x),
      .out_symbol_y(back_symbol_y),
      .out_error_x (back_error_x),
      .out_error_y (back_error_y),
      .out_slip_x  (back_slip_x),
      .out_slip_y  (back_slip_y),
      .out_freq    (back_freq)
  );

  // Output block tags
  typedef struct packed {
    block_tag_t tag;
    frame_tag_t frame;
    pilot_refs_t pilots;
  } tag_word_t;

  // Tag line addressing
  typedef logic [TAG_ADDR_W-1:0] tag_addr_t;

  function automatic tag_addr_t next_tag(tag_addr_t address);
    return (address == tag_addr_t'(TAG_DEPTH - 1)) ? '0 : address + tag_addr_t'(1);
  endfunction

  tag_addr_t tag_write_addr_q;
  tag_addr_t tag_read_addr_q;
  tag_word_t tag_write;
  tag_word_t tag_read_data;

  // The monitor measures every pilot, blind lanes included, against these bits.
  assign tag_write = '{
          tag: aligned.tag,
          frame: aligned.frame,
          pilots: '{pilot: pilot, x_re: bit_x_re, x_im: bit_x_im, y_re: bit_y_re, y_im: bit_y_im}
      };
  tag_word_t tag_q[1:BACK_LAT-1];
  logic [BACK_LAT-1:0] tag_valid_q;

  // Tag line addresses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_write_addr_q <= '0;
      tag_read_addr_q <= '0;
      tag_valid_q <= '0;
    end else begin
      if (aligned_valid) begin
        tag_write_addr_q <= next_tag(tag_write_addr_q);
      end
      if (back_read) begin
        tag_read_addr_q <= next_tag(tag_read_addr_q);
      end
      tag_valid_q <= {tag_valid_q[BACK_LAT-2:0], back_read};
    end
  end

  // Tag line RAM
  fd_ram_1r1w #(
      .WIDTH($bits(tag_word_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tag_line (
      .clk         (clk),
      .write_enable(aligned_valid),
      .write_addr  (tag_write_addr_q),
      .write_data  (tag_write),
      .read_enable (back_read),
      .read_addr   (tag_read_addr_q),
      .read_data   (tag_read_data)
  );

  // Tag pipeline
  always_ff @(posedge clk) begin
    if (tag_valid_q[0]) begin
      tag_q[1] <= tag_read_data;
    end
    for (int stage = 2; stage < BACK_LAT; stage++) begin
      if (tag_valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // Output registers
  tag_word_t out_tag;
  logic out_lock;

  assign out_tag = tag_q[BACK_LAT-1];
  assign out_lock = out_tag.frame.lock;

  // Output block
  assign cpr_dm_valid = back_valid;
  assign cpr_dm_block = '{x: back_symbol_x, y: back_symbol_y};
  assign cpr_dm_tag = out_tag.tag;
  assign cpr_dm_frame = out_tag.frame;
  assign cpr_pm_pilots = out_tag.pilots;

  // Equalizer error feedback
  assign cpr_eq_error.valid = back_valid && out_lock;
  assign cpr_eq_error.seq = out_tag.tag.seq;
  assign cpr_eq_error.error = '{x: back_error_x, y: back_error_y};

  // Frequency error feedback, scaled and saturated
  logic signed [FREQ_SUM_W+FREQ_SHIFT-1:0] freq_scaled;
  logic signed [FREQ_W-1:0] freq_error;

  assign freq_scaled = (FREQ_SUM_W + FREQ_SHIFT)'(back_freq) <<< FREQ_SHIFT;

  always_comb begin
    if (freq_scaled > (FREQ_SUM_W + FREQ_SHIFT)'(2 ** (FREQ_W - 1) - 1)) begin
      freq_error = FREQ_W'(2 ** (FREQ_W - 1) - 1);
    end else if (freq_scaled < -(FREQ_SUM_W + FREQ_SHIFT)'(2 ** (FREQ_W - 1))) begin
      freq_error = FREQ_W'(-(2 ** (FREQ_W - 1)));
    end else begin
      freq_error = FREQ_W'(freq_scaled);
    end
  end

  assign cpr_foe_freq.valid = back_valid && out_lock;
  assign cpr_foe_freq.seq = out_tag.tag.seq;
  assign cpr_foe_freq.error = freq_error;

  // Status outputs
  assign cpr_ctrl_status.slip_x = back_valid && out_lock && back_slip_x;
  assign cpr_ctrl_status.slip_y = back_valid && out_lock && back_slip_y;

  /* verilator lint_off UNUSEDSIGNAL */
  // The mask, PRBS and segment valids equal aligned_valid, so they are not used.
  logic unused_valids;
  assign unused_valids = mask_valid ^ prbs_x_valid ^ prbs_y_valid ^ segment_valid
      ^ tag_valid_q[BACK_LAT-1] ^ freq_valid;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
