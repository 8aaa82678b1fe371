// Dispersion scan of the compensator. A marked block with scan_start begins a
// scan, and the band-edge tone products of its first N blocks are summed in
// four rotating rows of flops. The engine then scores every candidate
// dispersion against that sum, one row per beat and coarse before fine. The
// winner is reported SCAN_WAIT blocks after the last summed block, so the
// result lands on a block that the model can name. A start while a scan runs
// abandons it, and its engine work is flushed before the new one issues.
module fd_cdc_scan
  import fd_pkg::*;
  import fd_cdc_scan_pkg::*;
#(
    parameter int INPUT_LAT = 0
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                in_valid,
    input  logic                                in_commit,
    // beta belongs to coefficient generator
    /* verilator lint_off UNUSEDSIGNAL */
    input  cdc_cfg_t                            ctrl_cdc_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output scan_flags_t                         in_flags,
    input  logic                                forward_valid,
    input  scan_flags_t                         forward_flags,
    input  logic                                window_valid,
    input  scan_product_set_t [  SCAN_BINS-1:0] window_products,
    output logic                                scan_started,
    output logic                                scan_done,
    output logic signed       [SCAN_BETA_W-1:0] scan_beta
);

  // Local sizes
  localparam int ROWS = SCAN_BEATS;
  localparam int TREE_LEVELS = $clog2(SCAN_PATHS);
  localparam int TREE_RANKS = (TREE_LEVELS + 1) / 2;
  localparam int PATH_STAGES = 5;
  localparam int ISSUE_STAGES = PATH_STAGES + TREE_RANKS;
  localparam int PATH_SHIFT = $clog2(SCAN_PATHS);
  localparam int COARSE_INDEX_W = $clog2(SCAN_COARSE_MAX);
  localparam int FINE_INDEX_W = $clog2(SCAN_FINE_COUNT);
  localparam int ORED_W = SCAN_ACC_W;
  localparam logic [COARSE_INDEX_W-1:0] COARSE_LAST = COARSE_INDEX_W'(SCAN_COARSE_MAX - 1);
  localparam logic [FINE_INDEX_W-1:0] FINE_LAST = FINE_INDEX_W'(SCAN_FINE_COUNT - 1);
  localparam int SCORE_LAT = 7;
  localparam int RESULT_LAT = INPUT_LAT + 3 + SCAN_BEATS * (SCAN_COARSE_MAX + SCAN_FINE_COUNT)
      + 2 * (ISSUE_STAGES + SCORE_LAT) + 2;

  // Blocks come at most one per cycle, so the result must be ready within SCAN_WAIT cycles.
  if (RESULT_LAT > SCAN_WAIT) begin : g_wait_check
    $error("scan engine is slower than SCAN_WAIT");
  end

  // Engine states
  typedef enum logic [2:0] {
    ENGINE_IDLE,
    ENGINE_GATHER,
    ENGINE_SHIFT,
    ENGINE_COARSE,
    ENGINE_COARSE_WAIT,
    ENGINE_FINE_SETUP,
    ENGINE_FINE,
    ENGINE_FINE_WAIT
  } engine_state_e;

  typedef scan_acc_set_t [SCAN_PATHS-1:0] row_t;

  // Accumulation helpers
  function automatic scan_acc_t widen_add(input scan_acc_t sum, input tone_t product);
    scan_acc_t result;
    result.re = sum.re + SCAN_ACC_W'(product.re);
    result.im = sum.im + SCAN_ACC_W'(product.im);
    return result;
  endfunction

  function automatic scan_acc_set_t accumulate(input scan_acc_set_t sum,
                                               input scan_product_set_t products);
    scan_acc_set_t result;
    result.xx = widen_add(sum.xx, products.xx);
    result.xy = widen_add(sum.xy, products.xy);
    result.yx = widen_add(sum.yx, products.yx);
    result.yy = widen_add(sum.yy, products.yy);
    return result;
  endfunction

  // Ones' complement magnitude bits
  function automatic logic [ORED_W-1:0] magnitude_bits(input scan_acc_set_t value);
    logic [7:0][SCAN_ACC_W-1:0] view;
    logic [ORED_W-1:0] bits;
    view = value;
    bits = '0;
    for (int component = 0; component < 8; component++) begin
      bits |= view[component] ^ {SCAN_ACC_W{view[component][SCAN_ACC_W-1]}};
    end
    return bits;
  endfunction

  // Normalizing shift
  function automatic logic [SCAN_SHIFT_W-1:0] normalizing_shift(input logic [ORED_W-1:0] bits);
    logic [SCAN_SHIFT_W-1:0] shift;
    shift = '0;
    for (int bit_index = SCAN_VALUE_W - 1; bit_index < ORED_W; bit_index++) begin
      if (bits[bit_index]) begin
        shift = SCAN_SHIFT_W'(bit_index - (SCAN_VALUE_W - 2));
      end
    end
    return shift;
  endfunction

  // Start, block count, report
  logic running_q;
  logic [SCAN_COUNT_W-1:0] count_q;
  logic [SCAN_COUNT_W-1:0] last_index_q;
  logic [SCAN_COUNT_W-1:0] report_index_q;
  scan_range_t range_q;
  logic report_now;
  logic start_now;
  logic abandon;
  logic [SCAN_COUNT_W-1:0] start_last_index;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic pending_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic scan_started_q;
  logic scan_done_q;
  logic signed [SCAN_BETA_W-1:0] scan_beta_q;
  logic signed [SCAN_BETA_W-1:0] result_q;
  logic result_ready;

  // Start and report events
  assign report_now = in_valid && running_q && (count_q == report_index_q);
  assign start_now = in_valid && in_commit && ctrl_cdc_cfg.scan_start;
  assign abandon = start_now && running_q && !report_now;
  assign start_last_index = (ctrl_cdc_cfg.scan_blocks == '0) ? '0
      : SCAN_COUNT_W'(ctrl_cdc_cfg.scan_blocks) - 1'b1;

  // Input flags
  always_comb begin
    in_flags = '0;
    if (start_now) begin
      in_flags.first = 1'b1;
      in_flags.accumulate = 1'b1;
      in_flags.last = (start_last_index == '0);
    end else if (in_valid && running_q && (count_q <= last_index_q)) begin
      in_flags.accumulate = 1'b1;
      in_flags.last = (count_q == last_index_q);
    end
  end

  // Input side registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      count_q <= '0;
      last_index_q <= '0;
      report_index_q <= '0;
      pending_q <= 1'b0;
      scan_started_q <= 1'b0;
      scan_done_q <= 1'b0;
      scan_beta_q <= '0;
    end else begin
      scan_started_q <= start_now;
      scan_done_q <= report_now;
      if (report_now) begin
        scan_beta_q <= result_q;
      end
      if (start_now) begin
        running_q <= 1'b1;
        count_q <= SCAN_COUNT_W'(1);
        last_index_q <= start_last_index;
        report_index_q <= start_last_index + SCAN_COUNT_W'(SCAN_WAIT);
      end else if (report_now) begin
        running_q <= 1'b0;
      end else if (in_valid && running_q) begin
        count_q <= count_q + 1'b1;
      end
      if (start_now) begin
        pending_q <= 1'b1;
      end else if (result_ready) begin
        pending_q <= 1'b0;
      end
    end
  end

  // Range from scan block 0. The top is raised to the bottom if it lies below it.
  always_ff @(posedge clk) begin
    if (start_now) begin
      range_q.low <= ctrl_cdc_cfg.scan_min;
      range_q.high <= (ctrl_cdc_cfg.scan_max < ctrl_cdc_cfg.scan_min) ? ctrl_cdc_cfg.scan_min
          : ctrl_cdc_cfg.scan_max;
      range_q.coarse <= ctrl_cdc_cfg.scan_coarse;
      range_q.fine <= ctrl_cdc_cfg.scan_fine;
    end
  end

  assign scan_started = scan_started_q;
  assign scan_done = scan_done_q;
  assign scan_beta = scan_beta_q;

  // Marks aligned with products
  logic flags_valid_q;
  scan_flags_t [1:0] flags_q;

  // Flag pipeline valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_valid_q <= 1'b0;
    end else begin
      flags_valid_q <= forward_valid;
    end
  end

  // Flag pipeline
  always_ff @(posedge clk) begin
    if (forward_valid) begin
      flags_q[0] <= forward_flags;
    end
    if (flags_valid_q) begin
      flags_q[1] <= flags_q[0];
    end
  end

  // Rotating accumulation rows
  row_t [ROWS-1:0] rows_q;
  logic accumulate_now;
  logic issue;

  assign accumulate_now = window_valid && flags_q[1].accumulate;

  // Abandoned scan. The flags of its last blocks can still be on their way to the rows, so
  // until the new block 0 arrives only a first flag may set the engine going. The issue
  // valids time every stage up to the score, so clearing them drops the candidates in flight.
  logic first_due_q;
  logic engine_begin;

  assign engine_begin = accumulate_now && flags_q[1].last && (!first_due_q || flags_q[1].first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_due_q <= 1'b0;
    end else if (start_now) begin
      first_due_q <= 1'b1;
    end else if (accumulate_now && flags_q[1].first) begin
      first_due_q <= 1'b0;
    end
  end

  // Row accumulation
  always_ff @(posedge clk) begin
    if (accumulate_now) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int path = 0; path < SCAN_PATHS; path++) begin
          rows_q[row][path] <= accumulate(flags_q[1].first ? '0 : rows_q[row][path],
                                          window_products[row*SCAN_PATHS+path]);
        end
      end
    end else if (issue) begin
      for (int row = 0; row < ROWS; row++) begin
        rows_q[row] <= rows_q[(row+1)%ROWS];
      end
    end
  end

  // Engine sequencer
  engine_state_e state_q;
  logic [ROWS-1:0][ORED_W-1:0] row_bits_q;
  logic [SCAN_SHIFT_W-1:0] shift_q;
  logic [1:0] beat_q;
  logic [COARSE_INDEX_W-1:0] coarse_index_q;
  logic [FINE_INDEX_W-1:0] fine_index_q;
  logic signed [SCAN_BETA_W-1:0] candidate_q;
  logic signed [SCAN_WIDE_W-1:0] next_coarse_q;
  logic signed [SCAN_WIDE_W-1:0] fine_raw_q;
  logic signed [SCAN_WIDE_W-1:0] fine_d;
  logic signed [SCAN_WIDE_W-1:0] low_wide;
  logic signed [SCAN_WIDE_W-1:0] high_wide;
  logic signed [SCAN_BETA_W-1:0] fine_clamped;
  logic coarse_last;
  logic candidate_last;
  logic pass_done;
  logic signed [SCAN_BETA_W-1:0] pass_beta;
  logic [ORED_W-1:0] all_bits;

  // Engine control
  assign issue = (state_q == ENGINE_COARSE) || (state_q == ENGINE_FINE);
  assign low_wide = SCAN_WIDE_W'(range_q.low);
  assign high_wide = SCAN_WIDE_W'(range_q.high);
  assign fine_clamped = (fine_raw_q < low_wide) ? range_q.low
      : (fine_raw_q > high_wide) ? range_q.high : SCAN_BETA_W'(fine_raw_q);
  assign fine_d = fine_raw_q + SCAN_WIDE_W'({1'b0, range_q.fine});
  assign coarse_last = (coarse_index_q == COARSE_LAST) || (next_coarse_q > high_wide);
  assign candidate_last = (state_q == ENGINE_COARSE) ? coarse_last : (fine_index_q == FINE_LAST);
  assign result_ready = (state_q == ENGINE_FINE_WAIT) && pass_done;

  always_comb begin
    all_bits = '0;
    for (int row = 0; row < ROWS; row++) begin
      all_bits |= row_bits_q[row];
    end
  end

  // Engine state machine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ENGINE_IDLE;
      beat_q <= '0;
      coarse_index_q <= '0;
      fine_index_q <= '0;
      result_q <= '0;
    end else if (abandon) begin
      state_q <= ENGINE_IDLE;
    end else begin
      unique case (state_q)
        ENGINE_IDLE: begin
          if (engine_begin) begin
            state_q <= ENGINE_GATHER;
          end
        end
        ENGINE_GATHER: begin
          state_q <= ENGINE_SHIFT;
        end
        ENGINE_SHIFT: begin
          state_q <= ENGINE_COARSE;
          beat_q <= '0;
          coarse_index_q <= '0;
        end
        ENGINE_COARSE: begin
          beat_q <= beat_q + 1'b1;
          if (beat_q == 2'd3) begin
            if (coarse_last) begin
              state_q <= ENGINE_COARSE_WAIT;
            end else begin
              coarse_index_q <= coarse_index_q + 1'b1;
            end
          end
        end
        ENGINE_COARSE_WAIT: begin
          if (pass_done) begin
            state_q <= ENGINE_FINE_SETUP;
          end
        end
        ENGINE_FINE_SETUP: begin
          state_q <= ENGINE_FINE;
          beat_q <= '0;
          fine_index_q <= '0;
        end
        ENGINE_FINE: begin
          beat_q <= beat_q + 1'b1;
          if (beat_q == 2'd3) begin
            if (fine_index_q == FINE_LAST) begin
              state_q <= ENGINE_FINE_WAIT;
            end else begin
              fine_index_q <= fine_index_q + 1'b1;
            end
          end
        end
        ENGINE_FINE_WAIT: begin
          if (pass_done) begin
            state_q  <= ENGINE_IDLE;
            result_q <= pass_beta;
          end
        end
        default: begin
          state_q <= ENGINE_IDLE;
        end
      endcase
    end
  end

  // Shift and next candidates
  always_ff @(posedge clk) begin
    if (state_q == ENGINE_GATHER) begin
      for (int row = 0; row < ROWS; row++) begin
        logic [ORED_W-1:0] bits;
        bits = '0;
        for (int path = 0; path < SCAN_PATHS; path++) begin
          bits |= magnitude_bits(rows_q[row][path]);
        end
        row_bits_q[row] <= bits;
      end
    end
    if (state_q == ENGINE_SHIFT) begin
      shift_q <= normalizing_shift(all_bits);
      candidate_q <= range_q.low;
      next_coarse_q <= low_wide + SCAN_WIDE_W'({1'b0, range_q.coarse});
    end
    if ((state_q == ENGINE_COARSE) && (beat_q == 2'd3)) begin
      candidate_q   <= SCAN_BETA_W'(next_coarse_q);
      next_coarse_q <= next_coarse_q + SCAN_WIDE_W'({1'b0, range_q.coarse});
    end
    if ((state_q == ENGINE_COARSE_WAIT) && pass_done) begin
      fine_raw_q <= SCAN_WIDE_W'(pass_beta)
          - SCAN_WIDE_W'(SCAN_FINE_HALF) * SCAN_WIDE_W'({1'b0, range_q.fine});
    end
    if ((state_q == ENGINE_FINE_SETUP) || ((state_q == ENGINE_FINE) && (beat_q == 2'd3))) begin
      candidate_q <= fine_clamped;
      fine_raw_q  <= fine_d;
    end
  end

  // Beat ramp base
  logic [SCAN_BETA_W-1:0] beat_multiple;
  logic [SCAN_BETA_W-1:0] beat_base_q1;
  logic [ISSUE_STAGES-1:0] issue_valid_q;
  logic [ISSUE_STAGES-1:0][1:0] issue_beat_q;
  scan_candidate_t [ISSUE_STAGES-1:0] issue_candidate_q;
  scan_candidate_t issue_candidate;

  assign beat_multiple = (beat_q[1] ? SCAN_BETA_W'(candidate_q) << 1 : '0)
      + (beat_q[0] ? SCAN_BETA_W'(candidate_q) : '0);
  assign issue_candidate.beta = candidate_q;
  assign issue_candidate.last = candidate_last;

  // Beat ramp base register
  always_ff @(posedge clk) begin
    if (issue) begin
      beat_base_q1 <= beat_multiple << PATH_SHIFT;
    end
  end

  // Issue valids and candidates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= '0;
    end else if (abandon) begin
      issue_valid_q <= '0;
    end else begin
      issue_valid_q <= {issue_valid_q[ISSUE_STAGES-2:0], issue};
    end
  end

  // Issue pipeline
  always_ff @(posedge clk) begin
    if (issue) begin
      issue_beat_q[0] <= beat_q;
      issue_candidate_q[0] <= issue_candidate;
    end
    for (int stage = 1; stage < ISSUE_STAGES; stage++) begin
      if (issue_valid_q[stage-1]) begin
        issue_beat_q[stage] <= issue_beat_q[stage-1];
        issue_candidate_q[stage] <= issue_candidate_q[stage-1];
      end
    end
  end

  // Bin paths
  scan_term_set_t [SCAN_PATHS-1:0] terms;

  for (genvar path = 0; path < SCAN_PATHS; path++) begin : g_path
    fd_cdc_scan_path #(
        .PATH(path)
    ) u_path (
        .clk      (clk),
        .load     ({issue_valid_q[3:0], issue}),
        .head     (rows_q[0][path]),
        .shift    (shift_q),
        .beta     (candidate_q),
        .beat_base(beat_base_q1),
        .term     (terms[path])
    );
  end

  // Adder tree over paths. The exact sums are cut to SCAN_SUM_W bits.
  localparam int COMPONENTS = 8;
  localparam int TREE_SUM_W = SCAN_TERM_W + TREE_LEVELS;

  logic [COMPONENTS-1:0][SCAN_PATHS-1:0][SCAN_TERM_W-1:0] tree_terms;
  logic [COMPONENTS-1:0][TREE_SUM_W-1:0] tree_sums;
  logic [COMPONENTS-1:0][SCAN_SUM_W-1:0] path_sums;
  /* verilator lint_off UNUSEDSIGNAL */
  // The issue valids already time the sums
  logic tree_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar component = 0; component < COMPONENTS; component++) begin : g_component
    for (genvar path = 0; path < SCAN_PATHS; path++) begin : g_path_term
      assign tree_terms[component][path] = terms[path][component*SCAN_TERM_W+:SCAN_TERM_W];
    end
    assign path_sums[component] = SCAN_SUM_W'($signed(tree_sums[component]));
  end

  fd_adder_tree #(
      .COLUMNS(COMPONENTS),
      .N      (SCAN_PATHS),
      .IN_W   (SCAN_TERM_W),
      .SIGNED (1'b1)
  ) u_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_valid_q[PATH_STAGES-1]),
      .in_data  (tree_terms),
      .out_valid(tree_valid),
      .out_sum  (tree_sums)
  );

  // Score and ranking
  fd_cdc_scan_score u_score (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (abandon),
      .in_valid    (issue_valid_q[ISSUE_STAGES-1]),
      .in_beat     (issue_beat_q[ISSUE_STAGES-1]),
      .in_candidate(issue_candidate_q[ISSUE_STAGES-1]),
      .in_sums     (scan_sum_set_t'(path_sums)),
      .pass_done   (pass_done),
      .pass_beta   (pass_beta)
  );

endmodule
