// Carrier phase recovery, pilot stage. Each valid block goes into a delay
// line and through the reference path, which pushes the block's reference
// phases into a queue. When block m has pushed, block m - K comes out of the
// delay line, takes the phases around each lane from the queue head, and is
// derotated, decided and returned upstream as decision and frequency errors.
module fd_carrier
  import fd_pkg::*;
  import fd_carrier_pkg::*;
(
    input  logic          clk,
    // The synchronized reset also loads the configuration copies as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic          rst_n,
    /* verilator lint_on SYNCASYNCNET */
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
    output cpr_status_t   cpr_ctrl_status
);

  localparam int COPIES = 2;
  localparam int SYMBOL_READ_STAGE = 8;
  localparam int OUTPUT_STAGE = 10;
  localparam int LAST_STAGE = 13;
  localparam int LANE_FIRST_STAGE = 3;
  localparam int FREQ_STAGE = 5;
  // A block is written MASK_LAT after entry and its symbols are read REFS_LAT +
  // SYMBOL_READ_STAGE cycles after block m + K is written, plus one spare entry
  localparam int LINE_DEPTH = CPR_LOOKAHEAD_BLOCKS + REFS_LAT + SYMBOL_READ_STAGE + 1;
  localparam int LINE_ADDR_W = $clog2(LINE_DEPTH);
  localparam int LOOKAHEAD_W = $clog2(CPR_LOOKAHEAD_BLOCKS + 1);

  typedef logic [LINE_ADDR_W-1:0] line_addr_t;

  function automatic line_addr_t line_next(line_addr_t address);
    return (address == line_addr_t'(LINE_DEPTH - 1)) ? '0 : address + line_addr_t'(1);
  endfunction

  // Configuration copies
  frame_cfg_t [COPIES-1:0] copy_q;

  // Both copies follow the active configuration while reset is held
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_q <= {COPIES{ctrl_cpr_frame_cfg}};
    end else if (fs_cpr_valid && fs_cpr_tag.commit) begin
      copy_q[fs_cpr_frame.cfg_epoch] <= ctrl_cpr_frame_cfg;
    end
  end

  // Input registers
  logic in_valid_q;
  symbol_block_t in_block_q;
  block_tag_t in_tag_q;
  nco_tag_t in_nco_q;
  frame_tag_t in_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= fs_cpr_valid;
    end
  end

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

  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      copy_spacing[copy] = copy_q[copy].spacing;
      copy_seed_x[copy]  = copy_q[copy].seed_x;
      copy_seed_y[copy]  = copy_q[copy].seed_y;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      lane_format[lane] = copy_q[in_frame_q.epoch[lane]].format;
      lane_avg_m[lane]  = copy_q[in_frame_q.epoch[lane]].avg_m;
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
  } aligned_t;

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
          avg_m: lane_avg_m
      };
    end
    for (int stage = 1; stage < MASK_LAT; stage++) begin
      if (align_valid_q[stage-1]) begin
        align_q[stage] <= align_q[stage-1];
      end
    end
  end

  // Known lanes and references of a locked block
  logic aligned_valid;
  aligned_t aligned;
  logic aligned_lock;
  logic [LANES-1:0] known;
  logic [LANES-1:0] known_group_end;
  logic [LANES-1:0] known_pilot;
  known_bits_t [LANES-1:0] known_x;
  known_bits_t [LANES-1:0] known_y;

  assign aligned_valid = align_valid_q[MASK_LAT-1];
  assign aligned = align_q[MASK_LAT-1];
  assign aligned_lock = aligned.frame.lock;
  assign known = {LANES{aligned_lock}} & (header | pilot);
  assign known_group_end = {LANES{aligned_lock}} & group_end;
  assign known_pilot = {LANES{aligned_lock}} & pilot;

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
      .in_lock     (aligned_lock),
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

  // Delay line, written alongside the reference path
  line_addr_t write_addr_q;
  control_word_t control_write;
  symbol_word_t symbol_write;

  assign control_write = '{
          tag: aligned.tag,
          nco: aligned.nco,
          frame: aligned.frame,
          ref_mask: known_group_end | known_pilot
      };
  assign symbol_write = '{
          tag: aligned.tag,
          frame: aligned.frame,
          block: aligned.block,
          format: aligned.format,
          known: known,
          known_x: known_x,
          known_y: known_y
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q <= '0;
    end else if (aligned_valid) begin
      write_addr_q <= line_next(write_addr_q);
    end
  end

  // Block m - K leaves when block m has pushed its phases
  logic [LOOKAHEAD_W-1:0] pushed_blocks_q;
  logic control_read;
  line_addr_t read_addr_q;

  assign control_read = refs_valid && (pushed_blocks_q == LOOKAHEAD_W'(CPR_LOOKAHEAD_BLOCKS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_blocks_q <= '0;
      read_addr_q <= '0;
    end else begin
      if (refs_valid && (pushed_blocks_q != LOOKAHEAD_W'(CPR_LOOKAHEAD_BLOCKS))) begin
        pushed_blocks_q <= pushed_blocks_q + LOOKAHEAD_W'(1);
      end
      if (control_read) begin
        read_addr_q <= line_next(read_addr_q);
      end
    end
  end

  control_word_t control_read_data;
  symbol_word_t symbol_read_data;
  logic symbol_read;
  line_addr_t symbol_read_addr;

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

  // Symbol path sideband, stage s holds the block s cycles after the control read.
  // The tag and frame tag come back with the symbols, so only the early fields
  // travel in flops.
  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    nco_tag_t           nco;
    logic [INDEX_W-1:0] index;
    line_addr_t         address;
  } early_t;

  typedef struct packed {
    block_tag_t tag;
    frame_tag_t frame;
  } late_t;

  logic [LAST_STAGE:0] side_valid_q;
  early_t early_q[SYMBOL_READ_STAGE];
  late_t late_q[LAST_STAGE+1];
  line_addr_t read_addr_0_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[LAST_STAGE-1:0], control_read};
    end
  end

  always_ff @(posedge clk) begin
    if (control_read) begin
      read_addr_0_q <= read_addr_q;
    end
  end

  always_comb begin
    early_q[0] = '{
        seq: control_read_data.tag.seq,
        nco: control_read_data.nco,
        index: control_read_data.frame.index,
        address: read_addr_0_q
    };
    late_q[SYMBOL_READ_STAGE] = '{tag: symbol_read_data.tag, frame: symbol_read_data.frame};
  end

  for (genvar stage = 1; stage < SYMBOL_READ_STAGE; stage++) begin : g_early
    always_ff @(posedge clk) begin
      if (side_valid_q[stage-1]) begin
        early_q[stage] <= early_q[stage-1];
      end
    end
  end

  for (genvar stage = SYMBOL_READ_STAGE + 1; stage <= LAST_STAGE; stage++) begin : g_late
    always_ff @(posedge clk) begin
      if (side_valid_q[stage-1]) begin
        late_q[stage] <= late_q[stage-1];
      end
    end
  end

  assign symbol_read = side_valid_q[SYMBOL_READ_STAGE-1];
  assign symbol_read_addr = early_q[SYMBOL_READ_STAGE-1].address;

  // Phase queue and segments
  logic [QUEUE_COUNT_W-1:0] queue_count;
  phase_entry_t [REFS:0] queue_head;
  logic pop_valid;
  logic [REF_COUNT_W-1:0] pop_count;
  logic segment_valid;
  segment_t [LANES-1:0] segment;
  logic freq_valid;
  logic signed [23:0] freq_error;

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

  fd_carrier_phase u_phase (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (side_valid_q[0]),
      .in_lock    (control_read_data.frame.lock),
      .in_ref_mask(control_read_data.ref_mask),
      .queue_count(queue_count),
      .queue_head (queue_head),
      .pop_valid  (pop_valid),
      .pop_count  (pop_count),
      .out_valid  (segment_valid),
      .out_segment(segment),
      .freq_valid (freq_valid),
      .freq_error (freq_error)
  );

  // Lanes
  cplx_t [LANES-1:0] corrected_x;
  cplx_t [LANES-1:0] corrected_y;
  cplx_t [LANES-1:0] error_x;
  cplx_t [LANES-1:0] error_y;
  logic [9:0] lane_stage_valid;

  assign lane_stage_valid = side_valid_q[LAST_STAGE-1:LANE_FIRST_STAGE];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [INDEX_W-1:0] lane_index;
    logic [PHASE_W-1:0] nco_offset_q;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the top bits of the lane offset reach the 16-bit phase
    logic [  NCO_W-1:0] nco_offset;
    /* verilator lint_on UNUSEDSIGNAL */

    assign lane_index = early_q[LANE_FIRST_STAGE].index + INDEX_W'(lane);
    assign nco_offset = NCO_W'(lane) * early_q[LANE_FIRST_STAGE].nco.freq;

    always_ff @(posedge clk) begin
      if (side_valid_q[LANE_FIRST_STAGE]) begin
        nco_offset_q <= nco_offset[NCO_W-1-:PHASE_W];
      end
    end

    fd_carrier_lane u_lane (
        .clk          (clk),
        .stage_valid  (lane_stage_valid),
        .in_segment   (segment[lane]),
        .in_lane_index(lane_index),
        .in_nco_phase (early_q[LANE_FIRST_STAGE].nco.phase),
        .in_nco_offset(nco_offset_q),
        .in_symbol_x  (symbol_read_data.block.x[lane]),
        .in_symbol_y  (symbol_read_data.block.y[lane]),
        .in_format    (symbol_read_data.format[lane]),
        .in_known     (symbol_read_data.known[lane]),
        .in_known_x   (symbol_read_data.known_x[lane]),
        .in_known_y   (symbol_read_data.known_y[lane]),
        .in_lock      (late_q[OUTPUT_STAGE-1].frame.lock),
        .out_symbol_x (corrected_x[lane]),
        .out_symbol_y (corrected_y[lane]),
        .out_error_x  (error_x[lane]),
        .out_error_y  (error_y[lane])
    );
  end

  // Outputs
  assign cpr_dm_valid = side_valid_q[OUTPUT_STAGE];
  assign cpr_dm_block = '{x: corrected_x, y: corrected_y};
  assign cpr_dm_tag = late_q[OUTPUT_STAGE].tag;
  assign cpr_dm_frame = late_q[OUTPUT_STAGE].frame;

  assign cpr_eq_error.valid = side_valid_q[LAST_STAGE] && late_q[LAST_STAGE].frame.lock;
  assign cpr_eq_error.seq = late_q[LAST_STAGE].tag.seq;
  assign cpr_eq_error.error = '{x: error_x, y: error_y};

  assign cpr_foe_freq.valid = freq_valid;
  assign cpr_foe_freq.seq = early_q[FREQ_STAGE].seq;
  assign cpr_foe_freq.error = freq_error;

  // Slip correction belongs to a later release
  assign cpr_ctrl_status = '0;

  /* verilator lint_off UNUSEDSIGNAL */
  // Valids of the parallel mask, PRBS and segment pipelines match aligned_valid
  logic unused_valids;
  assign unused_valids = mask_valid ^ prbs_x_valid ^ prbs_y_valid ^ segment_valid;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
