// Ranking of the frequency search. Each pass brings eight column sums. A
// coarse pass holds two trials of four angles each and a fine pass a quarter
// of one trial's 32 angles, so the least sums are taken per half or over the
// fine trial's four passes before the trial meets the best so far. Every
// comparison is strict, so the earlier trial keeps a tie. Clear drops the
// passes in flight.
module fd_freq_search_rank
  import fd_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            clear,
    input  logic                                            pass_valid,
    input  logic        [FOE_COLUMNS-1:0][FOE_METRIC_W-1:0] pass_sums,
    input  logic                                            coarse_begin,
    input  logic                                            fine_begin,
    input  logic signed [      NCO_W-1:0]                   coarse_first,
    input  logic signed [      NCO_W-1:0]                   coarse_step,
    input  logic signed [      NCO_W-1:0]                   fine_back,
    input  logic signed [      NCO_W-1:0]                   fine_step,
    output logic                                            phase_done,
    output logic signed [      NCO_W-1:0]                   best_word,
    output logic signed [      NCO_W-1:0]                   result
);

  localparam int PAIRS = FOE_COLUMNS / 2;
  localparam int HALVES = 2;
  localparam int PASS_W = FOE_PASS_W;
  localparam int TRIAL_PASSES = FOE_FINE_ANGLES / FOE_COLUMNS;
  localparam int FINE_PASS_SHIFT = $clog2(TRIAL_PASSES);

  typedef logic [FOE_METRIC_W-1:0] metric_t;
  typedef logic signed [NCO_W-1:0] word_t;

  function automatic metric_t least(input metric_t left, input metric_t right);
    return (right < left) ? right : left;
  endfunction

  // Mode and pass count
  logic fine_q;
  logic [PASS_W-1:0] pass_q;

  // Least over columns
  logic valid_m1;
  logic valid_m2;
  logic valid_m3;
  logic [PASS_W-1:0] pass_m1;
  logic [PASS_W-1:0] pass_m2;
  logic [PASS_W-1:0] pass_m3;
  metric_t [PAIRS-1:0] pair_m1;
  metric_t [HALVES-1:0] half_m2;
  metric_t metric_m3;
  word_t word_m3;
  word_t trial_word_q;
  logic second_trial;
  logic take_second;
  logic trial_start;
  logic trial_end;

  // Candidates and ranking
  logic candidate_valid_q;
  logic candidate_first_q;
  logic candidate_last_q;
  metric_t candidate_metric_q;
  word_t candidate_word_q;
  metric_t best_metric_q;
  word_t best_word_q;
  logic phase_done_q;
  logic result_load;
  word_t result_q;

  // Mode and pass count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_q <= 1'b0;
      pass_q <= '0;
    end else if (coarse_begin) begin
      fine_q <= 1'b0;
      pass_q <= '0;
    end else if (fine_begin) begin
      fine_q <= 1'b1;
      pass_q <= '0;
    end else if (pass_valid) begin
      pass_q <= pass_q + 1'b1;
    end
  end

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m1 <= 1'b0;
      valid_m2 <= 1'b0;
      valid_m3 <= 1'b0;
    end else if (clear) begin
      valid_m1 <= 1'b0;
      valid_m2 <= 1'b0;
      valid_m3 <= 1'b0;
    end else begin
      valid_m1 <= pass_valid;
      valid_m2 <= valid_m1;
      valid_m3 <= valid_m2;
    end
  end

  // Least of column pairs
  always_ff @(posedge clk) begin
    if (pass_valid) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        pair_m1[pair] <= least(pass_sums[2*pair], pass_sums[2*pair+1]);
      end
      pass_m1 <= pass_q;
    end
  end

  // Least of each half, the four angles of a coarse trial
  always_ff @(posedge clk) begin
    if (valid_m1) begin
      for (int half = 0; half < HALVES; half++) begin
        half_m2[half] <= least(pair_m1[2*half], pair_m1[2*half+1]);
      end
      pass_m2 <= pass_m1;
    end
  end

  // Trial of each pass. Trial 179 does not exist, so the second half of the
  // last coarse pass never wins.
  assign second_trial = (32'(pass_m2) * 2 + 1) < FOE_COARSE_TRIALS;
  assign take_second = second_trial && (half_m2[1] < half_m2[0]);
  assign trial_end = !fine_q || (pass_m2[FINE_PASS_SHIFT-1:0] == '1);

  always_ff @(posedge clk) begin
    if (coarse_begin) begin
      trial_word_q <= coarse_first;
    end else if (fine_begin) begin
      trial_word_q <= best_word_q - fine_back;
    end else if (valid_m2 && trial_end) begin
      trial_word_q <= trial_word_q + (fine_q ? fine_step : coarse_step <<< 1);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_m2) begin
      if (fine_q) begin
        metric_m3 <= least(half_m2[0], half_m2[1]);
        word_m3   <= trial_word_q;
      end else begin
        metric_m3 <= take_second ? half_m2[1] : half_m2[0];
        word_m3   <= take_second ? trial_word_q + coarse_step : trial_word_q;
      end
      pass_m3 <= pass_m2;
    end
  end

  // Trial candidates, the least over a fine trial's four passes
  assign trial_start = !fine_q || (pass_m3[FINE_PASS_SHIFT-1:0] == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_valid_q <= 1'b0;
    end else if (clear) begin
      candidate_valid_q <= 1'b0;
    end else begin
      candidate_valid_q <= valid_m3 && (!fine_q || (pass_m3[FINE_PASS_SHIFT-1:0] == '1));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_m3) begin
      candidate_metric_q <= trial_start ? metric_m3 : least(candidate_metric_q, metric_m3);
      candidate_word_q   <= word_m3;
      if (fine_q) begin
        candidate_first_q <= pass_m3 == PASS_W'(TRIAL_PASSES - 1);
        candidate_last_q  <= pass_m3 == PASS_W'(FOE_FINE_PASSES - 1);
      end else begin
        candidate_first_q <= pass_m3 == '0;
        candidate_last_q  <= pass_m3 == PASS_W'(FOE_COARSE_PASSES - 1);
      end
    end
  end

  // Ranking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_done_q <= 1'b0;
    end else if (clear) begin
      phase_done_q <= 1'b0;
    end else begin
      phase_done_q <= candidate_valid_q && candidate_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (candidate_valid_q && (candidate_first_q || (candidate_metric_q < best_metric_q))) begin
      best_metric_q <= candidate_metric_q;
      best_word_q   <= candidate_word_q;
    end
  end

  // Result of the fine phase
  assign result_load = phase_done_q && fine_q;

  always_ff @(posedge clk) begin
    if (result_load) begin
      result_q <= best_word_q;
    end
  end

  assign phase_done = phase_done_q;
  assign best_word = best_word_q;
  assign result = result_q;

endmodule
