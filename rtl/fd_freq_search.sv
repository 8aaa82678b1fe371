// Minimum-distance frequency search. A start captures 128 X symbols and sums
// their magnitudes for the grid of the frame's format, then the engine scores
// eight trial-and-angle pairs per pass on the capture, with LANES/4 symbol
// rows in each of eight columns, and the ranking picks the coarse winner,
// centres the fine trials on it and keeps the fine winner. The result is
// handed to the NCO on the landing block, a fixed number of blocks after the
// start. A start while a search runs abandons it and clears every valid of
// the engine, so the new capture starts from an empty pipeline.
module fd_freq_search
  import fd_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         block_valid,
    input  logic                         block_start,
    input  symbol_vec_t                  block_x,
    input  logic        [FOE_STEP_W-1:0] cfg_coarse,
    input  logic        [FOE_STEP_W-1:0] cfg_fine,
    input  format_e                      cfg_format,
    output logic                         search_land,
    output logic                         search_busy,
    output logic signed [     NCO_W-1:0] search_result
);

  localparam int ROWS = FOE_ROWS;
  localparam int COLUMNS = FOE_COLUMNS;
  localparam int WORDS = 2;
  localparam int COLUMNS_PER_WORD = COLUMNS / WORDS;
  localparam int BEATS = FOE_PASS_BEATS;
  localparam int BEAT_W = $clog2(BEATS);
  localparam int ROW_SHIFT = $clog2(ROWS);
  localparam int ROWS_PER_BLOCK = LANES / ROWS;
  localparam int CAPTURE_BLOCKS = FOE_CAPTURE_LEN / LANES;
  localparam int COUNT_W = $clog2(FOE_SEARCH_BLOCKS + 1);
  localparam int PASS_W = FOE_PASS_W;
  localparam int COLUMN_W = $clog2(COLUMNS);
  localparam int COARSE_ANGLE_SHIFT = PHASE_W - 2 - $clog2(FOE_COARSE_ANGLES);
  localparam int FINE_ANGLE_SHIFT = PHASE_W - 2 - $clog2(FOE_FINE_ANGLES);
  localparam int FINE_PASS_SHIFT = $clog2(FOE_FINE_ANGLES / COLUMNS);
  localparam int TREE_W = FOE_DIST_W + $clog2(ROWS);
  localparam int COARSE_HALF = (FOE_COARSE_TRIALS - 1) / 2;
  localparam int FINE_HALF = (FOE_FINE_TRIALS - 1) / 2;
  localparam int MAGNITUDE_IN_W = DATA_W + 1;
  localparam int MAGNITUDE_TREE_W = MAGNITUDE_IN_W + $clog2(LANES);
  localparam int BLOCK_COUNT_W = $clog2(CAPTURE_BLOCKS + 1);
  localparam int TREE_STAGES = ($clog2(ROWS) + 1) / 2;
  localparam int MAGNITUDE_STAGES = ($clog2(LANES) + 1) / 2;

  typedef logic signed [NCO_W-1:0] word_t;
  typedef cplx_t [ROWS-1:0] row_t;

  typedef enum logic [2:0] {
    IDLE,
    CAPTURE,
    MEASURE,
    COARSE,
    COARSE_WAIT,
    FINE,
    FINE_WAIT,
    READY
  } state_e;

  state_e state_q;

  // Block side
  logic running_q;
  logic [COUNT_W-1:0] block_count_q;
  logic start_accept;
  logic abandon;
  logic capture_shift;
  logic capture_full;

  // Capture and steps
  row_t [BEATS-1:0] rows_q;
  word_t coarse_step_q;
  word_t coarse_double_q;
  word_t fine_step_q;
  word_t coarse_first_q;
  word_t fine_back_q;
  format_e format_q;

  // Capture magnitudes and grid
  logic magnitude_valid_m1;
  logic [LANES-1:0][MAGNITUDE_IN_W-1:0] magnitude_m1;
  logic [MAGNITUDE_STAGES:1] magnitude_valid_q;
  logic magnitude_tree_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The local valids time both trees
  logic magnitude_tree_done;
  logic tree_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MAGNITUDE_TREE_W-1:0] magnitude_tree_sum;
  logic [BLOCK_COUNT_W-1:0] measured_blocks_q;
  logic [FOE_MAGNITUDE_W-1:0] magnitude_sum_q;
  logic sum_done_q;
  logic grid_ready_q;
  foe_grid_t grid_q;

  // Sequencer
  logic issue_valid;
  logic issue_last_beat;
  logic issue_last_pass;
  logic issue_trial_end;
  logic coarse_begin;
  logic fine_begin;
  logic [BEAT_W-1:0] beat_q;
  logic [PASS_W-1:0] pass_q;
  logic [PASS_W-1:0] pass_last_q;
  word_t [WORDS-1:0] word_q;
  logic [COLUMNS-1:0][PHASE_W-1:0] column_angle;

  // Ramp phases
  logic valid_e1;
  logic valid_e2;
  word_t [WORDS-1:0] ramp_base_e1;
  word_t [WORDS-1:0][ROWS-1:0] row_offset_e1;
  logic [COLUMNS-1:0][PHASE_W-1:0] column_angle_e1;
  logic [WORDS-1:0][ROWS-1:0][PHASE_W-1:0] ramp_phase;
  logic [COLUMNS-1:0][ROWS-1:0][PHASE_W-1:0] path_phase_e2;

  // Paths and trees
  logic valid_e3;
  logic valid_e4;
  logic valid_e5;
  logic valid_e6;
  logic valid_e7;
  logic valid_e8;
  logic [COLUMNS-1:0][ROWS-1:0][FOE_DIST_W-1:0] distance_e8;
  logic [TREE_STAGES:1] tree_valid_q;
  logic tree_valid;
  logic [COLUMNS-1:0][TREE_W-1:0] tree_sum;

  // Pass sums
  logic [BEAT_W-1:0] sum_beat_q;
  logic [COLUMNS-1:0][FOE_METRIC_W-1:0] pass_sum_q;
  logic pass_done_q;
  logic phase_done;
  word_t best_word;

  // Start, block count and landing
  assign search_land = block_valid && running_q && (block_count_q == COUNT_W'(FOE_SEARCH_BLOCKS));
  assign start_accept = block_valid && block_start;
  assign abandon = start_accept && running_q && !search_land;
  assign capture_shift = start_accept
      || (block_valid && running_q && !search_land && (block_count_q < COUNT_W'(CAPTURE_BLOCKS)));
  assign capture_full = block_count_q >= COUNT_W'(CAPTURE_BLOCKS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      block_count_q <= '0;
    end else if (start_accept) begin
      running_q <= 1'b1;
      block_count_q <= COUNT_W'(1);
    end else if (search_land) begin
      running_q <= 1'b0;
      block_count_q <= '0;
    end else if (block_valid && running_q) begin
      block_count_q <= block_count_q + 1'b1;
    end
  end

  // Steps of the start block
  always_ff @(posedge clk) begin
    if (start_accept) begin
      coarse_step_q <= word_t'(cfg_coarse);
      coarse_double_q <= word_t'(cfg_coarse) <<< 1;
      fine_step_q <= word_t'(cfg_fine);
      coarse_first_q <= -(word_t'(cfg_coarse) * word_t'(COARSE_HALF));
      fine_back_q <= word_t'(cfg_fine) * word_t'(FINE_HALF);
      format_q <= cfg_format;
    end
  end

  // Grid of a capture: fixed for QPSK, and for 16QAM and 64QAM the odd
  // multiples of the unit that the mean component magnitude gives
  function automatic foe_grid_t grid_of(input logic [FOE_MAGNITUDE_W-1:0] magnitude_sum,
                                        input format_e format);
    foe_grid_t grid;
    logic [FOE_GRID_W-1:0] unit;
    grid = '0;
    case (format)
      FMT_16QAM: begin
        unit = FOE_GRID_W'(magnitude_sum >> 9);
        grid.top = 2'd1;
      end
      FMT_64QAM: begin
        unit = FOE_GRID_W'(magnitude_sum >> 10);
        grid.top = 2'd3;
      end
      default: begin
        unit = FOE_GRID_W'(UNIT_QPSK);
        grid.top = 2'd0;
      end
    endcase
    for (int level = 0; level < FOE_GRID_LEVELS; level++) begin
      grid.point[level] = FOE_GRID_W'((2 * level + 1) * unit);
      if (level > 0) begin
        grid.threshold[level] = FOE_GRID_W'(2 * level * unit);
      end
    end
    return grid;
  endfunction

  // |component|, with |-2048| = 2048
  function automatic logic [DATA_W-1:0] magnitude(input comp_t component);
    return component[DATA_W-1] ? DATA_W'(-component) : DATA_W'(component);
  endfunction

  // Component magnitudes of each captured block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      magnitude_valid_m1 <= 1'b0;
    end else begin
      magnitude_valid_m1 <= capture_shift;
    end
  end

  // Tree valids kept here as well, so that a start drops the blocks of an abandoned capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      magnitude_valid_q <= '0;
    end else if (start_accept) begin
      magnitude_valid_q <= '0;
    end else begin
      magnitude_valid_q <= MAGNITUDE_STAGES'({magnitude_valid_q, magnitude_valid_m1});
    end
  end

  assign magnitude_tree_valid = magnitude_valid_q[MAGNITUDE_STAGES];

  always_ff @(posedge clk) begin
    if (capture_shift) begin
      for (int lane = 0; lane < LANES; lane++) begin
        magnitude_m1[lane] <= MAGNITUDE_IN_W'(magnitude(block_x[lane].re))
            + MAGNITUDE_IN_W'(magnitude(block_x[lane].im));
      end
    end
  end

  fd_adder_tree #(
      .COLUMNS(1),
      .N      (LANES),
      .IN_W   (MAGNITUDE_IN_W),
      .SIGNED (1'b0)
  ) u_magnitude_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (magnitude_valid_m1),
      .in_data  (magnitude_m1),
      .out_valid(magnitude_tree_done),
      .out_sum  (magnitude_tree_sum)
  );

  // Magnitude sum over the capture, then its grid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      measured_blocks_q <= '0;
      sum_done_q <= 1'b0;
      grid_ready_q <= 1'b0;
    end else if (start_accept) begin
      measured_blocks_q <= '0;
      sum_done_q <= 1'b0;
      grid_ready_q <= 1'b0;
    end else begin
      if (magnitude_tree_valid) begin
        measured_blocks_q <= measured_blocks_q + 1'b1;
      end
      sum_done_q <= magnitude_tree_valid
          && (measured_blocks_q == BLOCK_COUNT_W'(CAPTURE_BLOCKS - 1));
      if (sum_done_q) begin
        grid_ready_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (magnitude_tree_valid) begin
      if (measured_blocks_q == '0) begin
        magnitude_sum_q <= FOE_MAGNITUDE_W'(magnitude_tree_sum);
      end else begin
        magnitude_sum_q <= magnitude_sum_q + FOE_MAGNITUDE_W'(magnitude_tree_sum);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sum_done_q) begin
      grid_q <= grid_of(magnitude_sum_q, format_q);
    end
  end

  // Capture, filled a block at a time and rotated a row per beat
  always_ff @(posedge clk) begin
    if (capture_shift) begin
      for (int row = 0; row < BEATS; row++) begin
        if (row < BEATS - ROWS_PER_BLOCK) begin
          rows_q[row] <= rows_q[row+ROWS_PER_BLOCK];
        end else begin
          rows_q[row] <= block_x[(row-(BEATS-ROWS_PER_BLOCK))*ROWS+:ROWS];
        end
      end
    end else if (valid_e2) begin
      for (int row = 0; row < BEATS; row++) begin
        rows_q[row] <= rows_q[(row+1)%BEATS];
      end
    end
  end

  // Sequencer state machine
  assign issue_valid = (state_q == COARSE) || (state_q == FINE);
  assign issue_last_beat = beat_q == BEAT_W'(BEATS - 1);
  assign issue_last_pass = pass_q == pass_last_q;
  assign coarse_begin = (state_q == MEASURE) && grid_ready_q;
  assign fine_begin = (state_q == COARSE_WAIT) && phase_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= IDLE;
      beat_q <= '0;
      pass_q <= '0;
      pass_last_q <= '0;
    end else if (start_accept) begin
      state_q <= CAPTURE;
    end else if (search_land) begin
      state_q <= IDLE;
    end else begin
      case (state_q)
        CAPTURE: begin
          if (capture_full) begin
            state_q <= MEASURE;
          end
        end
        MEASURE: begin
          if (grid_ready_q) begin
            state_q <= COARSE;
            beat_q <= '0;
            pass_q <= '0;
            pass_last_q <= PASS_W'(FOE_COARSE_PASSES - 1);
          end
        end
        COARSE, FINE: begin
          beat_q <= beat_q + 1'b1;
          if (issue_last_beat) begin
            pass_q <= pass_q + 1'b1;
            if (issue_last_pass) begin
              state_q <= (state_q == COARSE) ? COARSE_WAIT : FINE_WAIT;
            end
          end
        end
        COARSE_WAIT: begin
          if (phase_done) begin
            state_q <= FINE;
            beat_q <= '0;
            pass_q <= '0;
            pass_last_q <= PASS_W'(FOE_FINE_PASSES - 1);
          end
        end
        FINE_WAIT: begin
          if (phase_done) begin
            state_q <= READY;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Trial words. A coarse pass holds two neighbouring trials and a fine pass
  // a quarter of one trial's angles, so the fine word steps every fourth pass.
  assign issue_trial_end = issue_valid && issue_last_beat
      && ((state_q == COARSE) || (pass_q[FINE_PASS_SHIFT-1:0] == '1));

  always_ff @(posedge clk) begin
    if (coarse_begin) begin
      word_q[0] <= coarse_first_q;
      word_q[1] <= coarse_first_q + coarse_step_q;
    end else if (fine_begin) begin
      word_q[0] <= best_word - fine_back_q;
      word_q[1] <= best_word - fine_back_q;
    end else if (issue_trial_end) begin
      for (int word = 0; word < WORDS; word++) begin
        word_q[word] <= word_q[word] + ((state_q == COARSE) ? coarse_double_q : fine_step_q);
      end
    end
  end

  // Column test angles, 1/16 turn apart within a coarse trial and 1/128 turn
  // apart across the four passes of a fine trial
  always_comb begin
    for (int column = 0; column < COLUMNS; column++) begin
      if (state_q == FINE) begin
        column_angle[column] = PHASE_W'({
          pass_q[FINE_PASS_SHIFT-1:0], COLUMN_W'(column)
        }) << FINE_ANGLE_SHIFT;
      end else begin
        column_angle[column] = PHASE_W'(column % COLUMNS_PER_WORD) << COARSE_ANGLE_SHIFT;
      end
    end
  end

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e1 <= 1'b0;
      valid_e2 <= 1'b0;
      valid_e3 <= 1'b0;
      valid_e4 <= 1'b0;
      valid_e5 <= 1'b0;
      valid_e6 <= 1'b0;
      valid_e7 <= 1'b0;
      valid_e8 <= 1'b0;
    end else if (abandon) begin
      valid_e1 <= 1'b0;
      valid_e2 <= 1'b0;
      valid_e3 <= 1'b0;
      valid_e4 <= 1'b0;
      valid_e5 <= 1'b0;
      valid_e6 <= 1'b0;
      valid_e7 <= 1'b0;
      valid_e8 <= 1'b0;
    end else begin
      valid_e1 <= issue_valid;
      valid_e2 <= valid_e1;
      valid_e3 <= valid_e2;
      valid_e4 <= valid_e3;
      valid_e5 <= valid_e4;
      valid_e6 <= valid_e5;
      valid_e7 <= valid_e6;
      valid_e8 <= valid_e7;
    end
  end

  // Ramp bases and row offsets
  always_ff @(posedge clk) begin
    if (issue_valid) begin
      for (int word = 0; word < WORDS; word++) begin
        ramp_base_e1[word] <= (word_q[word] * word_t'(beat_q)) <<< ROW_SHIFT;
        for (int row = 0; row < ROWS; row++) begin
          row_offset_e1[word][row] <= word_q[word] * word_t'(row);
        end
      end
      column_angle_e1 <= column_angle;
    end
  end

  // Ramp phases with the column's test angle
  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      for (int row = 0; row < ROWS; row++) begin
        ramp_phase[word][row] = PHASE_W'((ramp_base_e1[word] + row_offset_e1[word][row])
                                         >> (NCO_W - PHASE_W));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_e1) begin
      for (int column = 0; column < COLUMNS; column++) begin
        for (int row = 0; row < ROWS; row++) begin
          path_phase_e2[column][row] <= ramp_phase[column/COLUMNS_PER_WORD][row]
              + column_angle_e1[column];
        end
      end
    end
  end

  // Symbol paths
  for (genvar column = 0; column < COLUMNS; column++) begin : g_column
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      fd_freq_search_path u_path (
          .clk         (clk),
          .rst_n       (rst_n),
          .in_valid    (valid_e2),
          .in_phase    (path_phase_e2[column][row]),
          .in_symbol   (rows_q[0][row]),
          .in_grid     (grid_q),
          .out_distance(distance_e8[column][row])
      );
    end
  end

  // Adder trees over the rows of each column
  fd_adder_tree #(
      .COLUMNS(COLUMNS),
      .N      (ROWS),
      .IN_W   (FOE_DIST_W),
      .SIGNED (1'b0)
  ) u_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_e8),
      .in_data  (distance_e8),
      .out_valid(tree_done),
      .out_sum  (tree_sum)
  );

  // Row tree valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_valid_q <= '0;
    end else if (abandon) begin
      tree_valid_q <= '0;
    end else begin
      tree_valid_q <= TREE_STAGES'({tree_valid_q, valid_e8});
    end
  end

  assign tree_valid = tree_valid_q[TREE_STAGES];

  // Pass sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_beat_q  <= '0;
      pass_done_q <= 1'b0;
    end else if (abandon) begin
      sum_beat_q  <= '0;
      pass_done_q <= 1'b0;
    end else begin
      if (tree_valid) begin
        sum_beat_q <= sum_beat_q + 1'b1;
      end
      pass_done_q <= tree_valid && (sum_beat_q == BEAT_W'(BEATS - 1));
    end
  end

  always_ff @(posedge clk) begin
    if (tree_valid) begin
      for (int column = 0; column < COLUMNS; column++) begin
        if (sum_beat_q == '0) begin
          pass_sum_q[column] <= FOE_METRIC_W'(tree_sum[column]);
        end else begin
          pass_sum_q[column] <= pass_sum_q[column] + FOE_METRIC_W'(tree_sum[column]);
        end
      end
    end
  end

  // Least sums and trial ranking
  fd_freq_search_rank u_rank (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (abandon),
      .pass_valid  (pass_done_q),
      .pass_sums   (pass_sum_q),
      .coarse_begin(coarse_begin),
      .fine_begin  (fine_begin),
      .coarse_first(coarse_first_q),
      .coarse_step (coarse_step_q),
      .fine_back   (fine_back_q),
      .fine_step   (fine_step_q),
      .phase_done  (phase_done),
      .best_word   (best_word),
      .result      (search_result)
  );

  assign search_busy = running_q;

endmodule
