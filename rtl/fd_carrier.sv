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
  // Tags are read when the block is finished, K blocks and the pipeline later.
  // A tag written in the cycle of a read needs its own entry, because the read
  // frees its entry only at the end of that cycle.
  localparam int TAG_DEPTH = CPR_LOOKAHEAD_BLOCKS + REFS_LAT + FINISHED_STAGE + 2;
  localparam int HALO_COUNT_W = $clog2(CPR_HALO_BLOCKS + 1);
  localparam int BACK_COUNT_W = $clog2(CPR_BACK_BLOCKS + 1);

  localparam int GROUP_LANES = 8;
  localparam int GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;

  // Aligned block
  logic aligned_valid;
  symbol_block_t aligned_block;
  block_tag_t aligned_tag;
  nco_tag_t aligned_nco;
  frame_tag_t aligned_frame;
  logic [LANES-1:0][1:0] aligned_format;
  logic [LANES-1:0][1:0] aligned_avg_m;
  logic [LANES-1:0] aligned_blind;
  lane_shape_t [LANES-1:0] aligned_shape;
  logic [LANES-1:0] known;
  known_bits_t [LANES-1:0] known_x;
  known_bits_t [LANES-1:0] known_y;
  logic [LANES-1:0] known_group_end;
  logic [LANES-1:0] known_pilot;
  logic [LANES-1:0] header_anchor;
  logic [LANES-1:0] restart;
  logic [LANES-1:0] unchecked;
  logic refs_lock;
  logic lock_start;
  pilot_refs_t aligned_pilots;

  // Masks, known bits and blind bookkeeping
  fd_carrier_frame u_frame (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (fs_cpr_valid),
      .in_block     (fs_cpr_block),
      .in_tag       (fs_cpr_tag),
      .in_nco       (fs_cpr_nco),
      .in_frame     (fs_cpr_frame),
      .in_cfg       (ctrl_cpr_frame_cfg),
      .out_valid    (aligned_valid),
      .out_block    (aligned_block),
      .out_tag      (aligned_tag),
      .out_nco      (aligned_nco),
      .out_frame    (aligned_frame),
      .out_format   (aligned_format),
      .out_avg_m    (aligned_avg_m),
      .out_blind    (aligned_blind),
      .out_shape    (aligned_shape),
      .out_known    (known),
      .out_known_x  (known_x),
      .out_known_y  (known_y),
      .out_group_end(known_group_end),
      .out_pilot    (known_pilot),
      .out_anchor   (header_anchor),
      .out_restart  (restart),
      .out_unchecked(unchecked),
      .out_refs_lock(refs_lock),
      .out_start    (lock_start),
      .out_pilots   (aligned_pilots)
  );

  // Reference path
  logic refs_valid;
  logic [REF_COUNT_W-1:0] refs_count;
  phase_entry_t [REFS:0] refs_entry;

  fd_carrier_refs u_refs (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (aligned_valid),
      .in_lock     (refs_lock),
      .in_index    (aligned_frame.index),
      .in_block    (aligned_block),
      .in_known    (known),
      .in_known_x  (known_x),
      .in_known_y  (known_y),
      .in_group_end(known_group_end),
      .in_pilot    (known_pilot),
      .in_avg_m    (aligned_avg_m),
      .out_valid   (refs_valid),
      .out_count   (refs_count),
      .out_entry   (refs_entry)
  );

  // Delay line words
  control_word_t control_write;
  symbol_word_t symbol_write;

  assign control_write = '{
          tag: aligned_tag,
          nco: aligned_nco,
          frame: aligned_frame,
          ref_mask: known_group_end | known_pilot,
          blind: aligned_blind
      };
  assign symbol_write = '{
          frame: aligned_frame,
          block: aligned_block,
          format: aligned_format,
          known: known,
          known_x: known_x,
          known_y: known_y,
          shape: aligned_shape,
          ref_mask: known_group_end | known_pilot,
          blind: aligned_blind,
          anchor: header_anchor,
          restart: restart,
          unchecked: unchecked,
          start: lock_start
      };

  // Delay line and side pipeline
  logic [FRONT_STAGE:0] side_valid_q;
  logic [GROUPS-1:0][FRONT_STAGE-1:LANE_FIRST_STAGE] lane_stage_valid;
  logic [INFO_SLICES-1:0] front_slice_valid;
  logic control_lock;
  logic [LANES-1:0] control_blind;
  logic [LANES-1:0] control_ref_mask;
  symbol_block_t line_block;
  logic [INDEX_W-1:0] lane_first_index;
  nco_tag_t lane_nco;
  logic [LANES-1:0] lane_blind;
  front_side_t front_side;

  fd_carrier_line #(
      .LINE_DEPTH       (LINE_DEPTH),
      .SYMBOL_READ_STAGE(SYMBOL_READ_STAGE),
      .FRONT_STAGE      (FRONT_STAGE),
      .LANE_FIRST_STAGE (LANE_FIRST_STAGE),
      .GROUPS           (GROUPS)
  ) u_line (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (aligned_valid),
      .in_control     (control_write),
      .in_symbol      (symbol_write),
      .in_push        (refs_valid),
      .out_side_valid (side_valid_q),
      .out_lane_valid (lane_stage_valid),
      .out_front_valid(front_slice_valid),
      .out_control_lock    (control_lock),
      .out_control_blind   (control_blind),
      .out_control_ref_mask(control_ref_mask),
      .out_block      (line_block),
      .out_lane_index (lane_first_index),
      .out_lane_nco   (lane_nco),
      .out_lane_blind (lane_blind),
      .out_front      (front_side)
  );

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
      .in_lock      (control_lock && !(&control_blind)),
      .in_ref_mask  (control_ref_mask),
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

    assign lane_index = lane_first_index + INDEX_W'(lane);
    assign nco_offset = NCO_W'(lane) * lane_nco.freq;

    // A blind lane has pilot phase 0, also next to lanes in pilot mode.
    assign lane_segment = lane_blind[lane] ? '0 : segment[lane];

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
      if (lane_stage_valid[lane/GROUP_LANES][LANE_FIRST_STAGE]) begin
        nco_offset_q <= nco_offset[NCO_W-1-:PHASE_W];
      end
    end

    fd_carrier_lane u_lane (
        .clk          (clk),
        .stage_valid  (lane_stage_valid[lane/GROUP_LANES]),
        .in_segment   (lane_segment),
        .in_lane_index(lane_index),
        .in_nco_phase (lane_nco.phase),
        .in_nco_offset(nco_offset_q),
        .in_symbol_x  (line_block.x[lane]),
        .in_symbol_y  (line_block.y[lane]),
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
      .in_slice_valid(front_slice_valid),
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
  block_tag_t out_tag;
  frame_tag_t out_frame;
  logic out_lock;

  // The monitor measures every pilot, blind lanes included, against the tag's bits.
  fd_carrier_tags #(
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_write  (aligned_valid),
      .in_tag    (aligned_tag),
      .in_frame  (aligned_frame),
      .in_pilots (aligned_pilots),
      .in_read   (back_read),
      .out_tag   (out_tag),
      .out_frame (out_frame),
      .out_pilots(cpr_pm_pilots)
  );

  assign out_lock = out_frame.lock;

  // Output block
  assign cpr_dm_valid = back_valid;
  assign cpr_dm_block = '{x: back_symbol_x, y: back_symbol_y};
  assign cpr_dm_tag = out_tag;
  assign cpr_dm_frame = out_frame;

  // Equalizer error feedback
  assign cpr_eq_error.valid = back_valid && out_lock;
  assign cpr_eq_error.seq = out_tag.seq;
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
  assign cpr_foe_freq.seq = out_tag.seq;
  assign cpr_foe_freq.error = freq_error;

  // Status outputs
  assign cpr_ctrl_status.slip_x = back_valid && out_lock && back_slip_x;
  assign cpr_ctrl_status.slip_y = back_valid && out_lock && back_slip_y;

  /* verilator lint_off UNUSEDSIGNAL */
  // The segment and frequency valids follow the side valid chain, so they are not used.
  logic unused_valids;
  assign unused_valids = segment_valid ^ freq_valid;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
