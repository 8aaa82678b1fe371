// Minimum-distance frequency search. A start captures 128 X symbols, then the
// engine scores every trial word on the capture, one test angle of one trial
// per pass, with LANES/4 paths that each derotate one symbol per cycle and
// measure its distance to the QPSK grid. The least metric over the coarse
// trials centres the fine trials, and the fine winner is handed to the NCO
// on the landing block, a fixed number of blocks after the start.
module fd_freq_search
  import fd_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          block_valid,
    input  logic                          block_start,
    input  symbol_vec_t                   block_x,
    input  logic        [ FOE_STEP_W-1:0] cfg_coarse,
    input  logic        [ FOE_STEP_W-1:0] cfg_fine,
    output logic                          search_land,
    output logic                          search_busy,
    output logic signed [      NCO_W-1:0] search_result
);

  localparam int PATHS = FOE_PATHS;
  localparam int BEATS = FOE_PASS_BEATS;
  localparam int BEAT_W = $clog2(BEATS);
  localparam int PATH_SHIFT = $clog2(PATHS);
  localparam int ROWS_PER_BLOCK = LANES / PATHS;
  localparam int CAPTURE_BLOCKS = FOE_CAPTURE_LEN / LANES;
  localparam int COUNT_W = $clog2(FOE_SEARCH_BLOCKS + 1);
  localparam int TRIAL_W = $clog2(FOE_COARSE_TRIALS);
  localparam int ANGLE_W = FOE_ANGLE_W;
  localparam int COARSE_ANGLE_SHIFT = PHASE_W - 2 - $clog2(FOE_COARSE_ANGLES);
  localparam int FINE_ANGLE_SHIFT = PHASE_W - 2 - ANGLE_W;
  localparam int TREE_W = FOE_DIST_W + PATH_SHIFT;
  localparam int COARSE_HALF = (FOE_COARSE_TRIALS - 1) / 2;
  localparam int FINE_HALF = (FOE_FINE_TRIALS - 1) / 2;

  typedef logic signed [NCO_W-1:0] word_t;
  typedef cplx_t [PATHS-1:0] row_t;

  typedef enum logic [2:0] {
    IDLE,
    CAPTURE,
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
  logic capture_shift;
  logic capture_full;

  // Capture and steps
  row_t [BEATS-1:0] rows_q;
  word_t coarse_step_q;
  word_t fine_step_q;
  word_t coarse_first_q;
  word_t fine_back_q;

  // Sequencer signals
  logic issue_valid;
  logic issue_last_beat;
  logic issue_last_angle;
  logic issue_last_trial;
  word_t step_q;
  word_t word_q;
  logic [BEAT_W-1:0] beat_q;
  logic [ANGLE_W-1:0] angle_q;
  logic [ANGLE_W-1:0] angle_last_q;
  logic [PHASE_W-1:0] angle_offset;
  logic [TRIAL_W-1:0] trial_q;
  logic [TRIAL_W-1:0] trial_last_q;

  // Ramp phases
  logic valid_e1;
  logic valid_e2;
  word_t ramp_base_e1;
  word_t [PATHS-1:0] path_offset_e1;
  logic [PHASE_W-1:0] angle_offset_e1;
  word_t [PATHS-1:0] path_sum;
  logic [PATHS-1:0][PHASE_W-1:0] path_phase_e2;

  // Paths and tree
  logic valid_e3;
  logic valid_e4;
  logic valid_e5;
  logic valid_e6;
  logic valid_e7;
  logic valid_e8;
  logic [PATHS-1:0][FOE_DIST_W-1:0] distance_e8;
  logic tree_valid;
  logic [TREE_W-1:0] tree_sum;

  // Metrics and ranking
  logic [BEAT_W-1:0] sum_beat_q;
  logic [FOE_METRIC_W-1:0] pass_sum_q;
  logic pass_done_q;
  logic [ANGLE_W-1:0] min_angle_q;
  logic [FOE_METRIC_W-1:0] metric_q;
  logic trial_done_q;
  logic [TRIAL_W-1:0] rank_trial_q;
  word_t rank_word_q;
  logic [FOE_METRIC_W-1:0] best_metric_q;
  word_t best_word_q;
  logic phase_done_q;
  logic result_load;
  word_t result_q;

  // Start, block count and landing
  assign search_land = block_valid && running_q
      && (block_count_q == COUNT_W'(FOE_SEARCH_BLOCKS));
  assign start_accept = block_valid && block_start && (!running_q || search_land);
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
      fine_step_q <= word_t'(cfg_fine);
      coarse_first_q <= -(word_t'(cfg_coarse) * word_t'(COARSE_HALF));
      fine_back_q <= word_t'(cfg_fine) * word_t'(FINE_HALF);
    end
  end

  // Capture, filled a block at a time and rotated a row per beat
  always_ff @(posedge clk) begin
    if (capture_shift) begin
      for (int row = 0; row < BEATS; row++) begin
        if (row < BEATS - ROWS_PER_BLOCK) begin
          rows_q[row] <= rows_q[row+ROWS_PER_BLOCK];
        end else begin
          rows_q[row] <= block_x[(row-(BEATS-ROWS_PER_BLOCK))*PATHS+:PATHS];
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
  assign issue_last_angle = angle_q == angle_last_q;
  assign issue_last_trial = trial_q == trial_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= IDLE;
      beat_q <= '0;
      angle_q <= '0;
      trial_q <= '0;
    end else if (start_accept) begin
      state_q <= CAPTURE;
    end else if (search_land) begin
      state_q <= IDLE;
    end else begin
      case (state_q)
        CAPTURE: begin
          if (capture_full) begin
            state_q <= COARSE;
            beat_q <= '0;
            angle_q <= '0;
            trial_q <= '0;
          end
        end
        COARSE, FINE: begin
          beat_q <= beat_q + 1'b1;
          if (issue_last_beat) begin
            angle_q <= angle_q + 1'b1;
            if (issue_last_angle) begin
              angle_q <= '0;
              trial_q <= trial_q + 1'b1;
              if (issue_last_trial) begin
                state_q <= (state_q == COARSE) ? COARSE_WAIT : FINE_WAIT;
              end
            end
          end
        end
        COARSE_WAIT: begin
          if (phase_done_q) begin
            state_q <= FINE;
            beat_q <= '0;
            angle_q <= '0;
            trial_q <= '0;
          end
        end
        FINE_WAIT: begin
          if (phase_done_q) begin
            state_q <= READY;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Trial words and steps
  always_ff @(posedge clk) begin
    if ((state_q == CAPTURE) && capture_full) begin
      step_q <= coarse_step_q;
      word_q <= coarse_first_q;
      trial_last_q <= TRIAL_W'(FOE_COARSE_TRIALS - 1);
      angle_last_q <= ANGLE_W'(FOE_COARSE_ANGLES - 1);
    end else if ((state_q == COARSE_WAIT) && phase_done_q) begin
      step_q <= fine_step_q;
      word_q <= best_word_q - fine_back_q;
      trial_last_q <= TRIAL_W'(FOE_FINE_TRIALS - 1);
      angle_last_q <= ANGLE_W'(FOE_FINE_ANGLES - 1);
    end else if (issue_valid && issue_last_beat && issue_last_angle) begin
      word_q <= word_q + step_q;
    end
  end

  // Test angle, 1/16 turn apart for coarse trials and 1/128 for fine ones
  assign angle_offset = (state_q == FINE) ? (PHASE_W'(angle_q) << FINE_ANGLE_SHIFT)
      : (PHASE_W'(angle_q) << COARSE_ANGLE_SHIFT);

  // Ramp base and path offsets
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

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      ramp_base_e1 <= (word_q * word_t'(beat_q)) <<< PATH_SHIFT;
      for (int path = 0; path < PATHS; path++) begin
        path_offset_e1[path] <= word_q * word_t'(path);
      end
      angle_offset_e1 <= angle_offset;
    end
  end

  // Ramp phases with test angle
  always_comb begin
    for (int path = 0; path < PATHS; path++) begin
      path_sum[path] = ramp_base_e1 + path_offset_e1[path];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_e1) begin
      for (int path = 0; path < PATHS; path++) begin
        path_phase_e2[path] <= path_sum[path][NCO_W-1-:PHASE_W] + angle_offset_e1;
      end
    end
  end

  // Symbol paths
  for (genvar path = 0; path < PATHS; path++) begin : g_path
    fd_freq_search_path u_path (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (valid_e2),
        .in_phase    (path_phase_e2[path]),
        .in_symbol   (rows_q[0][path]),
        .out_distance(distance_e8[path])
    );
  end

  // Adder tree over the paths
  fd_adder_tree #(
      .COLUMNS(1),
      .N      (PATHS),
      .IN_W   (FOE_DIST_W),
      .SIGNED (1'b0)
  ) u_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_e8),
      .in_data  (distance_e8),
      .out_valid(tree_valid),
      .out_sum  (tree_sum)
  );

  // Pass sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_beat_q <= '0;
      pass_done_q <= 1'b0;
      min_angle_q <= '0;
      trial_done_q <= 1'b0;
      phase_done_q <= 1'b0;
    end else begin
      if (tree_valid) begin
        sum_beat_q <= sum_beat_q + 1'b1;
      end
      pass_done_q <= tree_valid && (sum_beat_q == BEAT_W'(BEATS - 1));
      if (pass_done_q) begin
        min_angle_q <= (min_angle_q == angle_last_q) ? '0 : min_angle_q + 1'b1;
      end
      trial_done_q <= pass_done_q && (min_angle_q == angle_last_q);
      phase_done_q <= trial_done_q && (rank_trial_q == trial_last_q);
    end
  end

  always_ff @(posedge clk) begin
    if (tree_valid) begin
      if (sum_beat_q == '0) begin
        pass_sum_q <= FOE_METRIC_W'(tree_sum);
      end else begin
        pass_sum_q <= pass_sum_q + FOE_METRIC_W'(tree_sum);
      end
    end
  end

  // Least pass sum
  always_ff @(posedge clk) begin
    if (pass_done_q) begin
      if ((min_angle_q == '0) || (pass_sum_q < metric_q)) begin
        metric_q <= pass_sum_q;
      end
    end
  end

  // Trial ranking, ties keep earlier
  assign result_load = (state_q == FINE_WAIT) && phase_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_trial_q <= '0;
    end else if (((state_q == CAPTURE) && capture_full) || ((state_q == COARSE_WAIT) && phase_done_q)) begin
      rank_trial_q <= '0;
    end else if (trial_done_q) begin
      rank_trial_q <= rank_trial_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == CAPTURE) && capture_full) begin
      rank_word_q <= coarse_first_q;
    end else if ((state_q == COARSE_WAIT) && phase_done_q) begin
      rank_word_q <= best_word_q - fine_back_q;
    end else if (trial_done_q) begin
      rank_word_q <= rank_word_q + step_q;
    end

    if (trial_done_q && ((rank_trial_q == '0) || (metric_q < best_metric_q))) begin
      best_metric_q <= metric_q;
      best_word_q <= rank_word_q;
    end

    if (result_load) begin
      result_q <= best_word_q;
    end
  end

  assign search_result = result_q;
  assign search_busy = running_q;

endmodule
