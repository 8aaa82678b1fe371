// Frequency offset estimator. A 32-bit NCO steps by one frequency word per
// symbol, so each block gets LANES phases from its start phase and the word,
// and the lane modules derotate both polarizations with them. The word is
// the configured base plus an integrator driven by the pilot frequency error
// that carrier recovery returns DELAY_FREQ blocks later, or the result of
// the frequency search once it lands.
module fd_freq
  import fd_pkg::*;
(
    input  logic                      clk,
    // The synchronized reset also loads the configuration copy as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      eq_foe_valid,
    input  symbol_block_t             eq_foe_block,
    input  block_tag_t                eq_foe_tag,
    input  freq_fb_t                  cpr_foe_freq,
    input  foe_cfg_t                  ctrl_foe_cfg,
    output logic                      foe_fs_valid,
    output symbol_block_t             foe_fs_block,
    output block_tag_t                foe_fs_tag,
    output nco_tag_t                  foe_fs_nco,
    output foe_status_t               foe_ctrl_status,
    output logic          [NCO_W-1:0] foe_pm_integrator,
    output logic                      foe_ctrl_search_busy
);

  localparam int ERROR_W = 24;
  localparam int SHIFT_W = 5;
  localparam int ROUND_W = NCO_W + 1;
  localparam int WIDE_W = NCO_W + 2;

  typedef struct packed {
    logic signed [NCO_W-1:0] freq_base;
    logic track_enable;
    logic [SHIFT_W-1:0] ki_shift;
  } settings_t;

  typedef logic [NCO_W-1:0] word_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  localparam word_t WORD_MAX = {1'b0, {(NCO_W - 1) {1'b1}}};
  localparam word_t WORD_MIN = {1'b1, {(NCO_W - 1) {1'b0}}};

  // Signed sum clamped to the word range
  function automatic word_t add_saturate(input word_t left, input word_t right);
    logic signed [NCO_W:0] sum;
    sum = $signed({left[NCO_W-1], left}) + $signed({right[NCO_W-1], right});
    if (sum[NCO_W] != sum[NCO_W-1]) begin
      return sum[NCO_W] ? WORD_MIN : WORD_MAX;
    end
    return sum[NCO_W-1:0];
  endfunction

  // A wide sum clamped to the word range
  function automatic word_t clamp_wide(input wide_t sum);
    if (sum[WIDE_W-1:NCO_W-1] != '0 && sum[WIDE_W-1:NCO_W-1] != '1) begin
      return sum[WIDE_W-1] ? WORD_MIN : WORD_MAX;
    end
    return sum[NCO_W-1:0];
  endfunction

  function automatic wide_t widen(input word_t word);
    return wide_t'($signed(word));
  endfunction

  // round(error, shift) on the exact error, sign extended to the word
  function automatic word_t round_error(input logic signed [ERROR_W-1:0] error,
                                        input logic [SHIFT_W-1:0] shift);
    logic signed [ROUND_W-1:0] biased;
    logic signed [ROUND_W-1:0] half;
    half   = (shift == '0) ? '0 : ROUND_W'(1) <<< (shift - 1'b1);
    biased = ROUND_W'(error) + half;
    return word_t'(biased >>> shift);
  endfunction

  settings_t settings_q;
  logic settings_load;
  logic signed [ERROR_W-1:0] buffer_freq_error;
  logic search_start;
  logic search_land;
  logic signed [NCO_W-1:0] search_result;

  // Stage registers, suffix is the cycle the value is used in
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;
  logic valid_s6;
  logic valid_s7;
  logic valid_s8;

  symbol_block_t block_s1;
  symbol_block_t block_s2;
  symbol_block_t block_s3;
  symbol_block_t block_s4;
  symbol_block_t block_s5;
  symbol_block_t block_s6;

  block_tag_t tag_s1;
  block_tag_t tag_s2;
  block_tag_t tag_s3;
  block_tag_t tag_s4;
  block_tag_t tag_s5;
  block_tag_t tag_s6;
  block_tag_t tag_s7;
  block_tag_t tag_s8;

  logic land_s1;
  logic land_s2;
  logic land_s3;
  logic land_s4;
  logic land_s5;
  logic land_s6;
  logic land_s7;
  logic land_s8;

  word_t gain_s2;
  logic track_s2;
  word_t base_s2;
  word_t integrator_q;
  word_t integrator_next;
  logic signed [NCO_W:0] integrator_sum;
  word_t word_exact;
  word_t word_at_limit;
  word_t freq_next;
  word_t freq_s3;
  word_t accumulator_q;
  word_t start_phase_s4;
  word_t freq_s4;
  word_t [LANES-1:0] lane_offset_s5;
  word_t start_phase_s5;
  nco_tag_t nco_s5;
  word_t [LANES-1:0] lane_sum;
  logic [LANES-1:0][PHASE_W-1:0] lane_phase_s6;
  nco_tag_t nco_s6;
  nco_tag_t nco_s7;
  nco_tag_t nco_s8;
  word_t integrator_s3;
  word_t integrator_s4;
  word_t integrator_s5;
  word_t integrator_s6;
  word_t integrator_s7;
  word_t integrator_s8;

  // Configuration copy, loaded by the marked block and throughout reset
  assign settings_load = !rst_n || (eq_foe_valid && eq_foe_tag.commit);

  // A search result landing on a marked block replaces its base
  always_ff @(posedge clk) begin
    if (search_land) begin
      settings_q.freq_base <= search_result;
    end else if (settings_load) begin
      settings_q.freq_base <= ctrl_foe_cfg.freq_base;
    end
    if (settings_load) begin
      settings_q.track_enable <= ctrl_foe_cfg.track_enable;
      settings_q.ki_shift <= ctrl_foe_cfg.ki_shift;
    end
  end

  // Frequency search
  assign search_start = eq_foe_valid && eq_foe_tag.commit && ctrl_foe_cfg.search_start;

  fd_freq_search u_search (
      .clk          (clk),
      .rst_n        (rst_n),
      .block_valid  (eq_foe_valid),
      .block_start  (search_start),
      .block_x      (eq_foe_block.x),
      .cfg_coarse   (ctrl_foe_cfg.search_coarse),
      .cfg_fine     (ctrl_foe_cfg.search_fine),
      .search_land  (search_land),
      .search_busy  (foe_ctrl_search_busy),
      .search_result(search_result)
  );

  // Pilot frequency error of each block
  fd_freq_feedback u_feedback (
      .clk              (clk),
      .rst_n            (rst_n),
      .cpr_foe_freq     (cpr_foe_freq),
      .block_valid      (eq_foe_valid),
      .block_seq        (eq_foe_tag.seq),
      .buffer_freq_error(buffer_freq_error)
  );

  // Valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
      valid_s8 <= 1'b0;
      foe_fs_valid <= 1'b0;
      land_s1 <= 1'b0;
      land_s2 <= 1'b0;
      land_s3 <= 1'b0;
      land_s4 <= 1'b0;
      land_s5 <= 1'b0;
      land_s6 <= 1'b0;
      land_s7 <= 1'b0;
      land_s8 <= 1'b0;
    end else begin
      valid_s1 <= eq_foe_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
      valid_s7 <= valid_s6;
      valid_s8 <= valid_s7;
      foe_fs_valid <= valid_s8;
      land_s1 <= search_land;
      land_s2 <= land_s1;
      land_s3 <= land_s2;
      land_s4 <= land_s3;
      land_s5 <= land_s4;
      land_s6 <= land_s5;
      land_s7 <= land_s6;
      land_s8 <= land_s7;
    end
  end

  // Symbols wait for their phases
  always_ff @(posedge clk) begin
    if (eq_foe_valid) begin
      block_s1 <= eq_foe_block;
      tag_s1   <= eq_foe_tag;
    end
    if (valid_s1) begin
      block_s2 <= block_s1;
      tag_s2   <= tag_s1;
    end
    if (valid_s2) begin
      block_s3 <= block_s2;
      tag_s3   <= tag_s2;
    end
    if (valid_s3) begin
      block_s4 <= block_s3;
      tag_s4   <= tag_s3;
    end
    if (valid_s4) begin
      block_s5 <= block_s4;
      tag_s5   <= tag_s4;
    end
    if (valid_s5) begin
      block_s6 <= block_s5;
      tag_s6   <= tag_s5;
    end
    if (valid_s6) begin
      tag_s7 <= tag_s6;
    end
    if (valid_s7) begin
      tag_s8 <= tag_s7;
    end
  end

  // Loop gain
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      gain_s2  <= round_error(buffer_freq_error, settings_q.ki_shift);
      track_s2 <= settings_q.track_enable;
      base_s2  <= settings_q.freq_base;
    end
  end

  // Integrator and frequency word, cleared by a landing search result.
  // sat(base + sat(I + gain)) is taken as a three-input sum, with the base
  // plus the integrator limit chosen when the integrator itself clamps, so
  // the stage holds one carry chain instead of two in series.
  always_comb begin
    integrator_sum = $signed({integrator_q[NCO_W-1], integrator_q}) +
        $signed({gain_s2[NCO_W-1], gain_s2});
    integrator_next = add_saturate(integrator_q, gain_s2);
    word_exact = clamp_wide(widen(base_s2) + widen(integrator_q) + widen(gain_s2));
    word_at_limit = integrator_sum[NCO_W] ? clamp_wide(widen(base_s2) + widen(WORD_MIN)) :
        clamp_wide(widen(base_s2) + widen(WORD_MAX));
    if (!track_s2 || land_s2) begin
      integrator_next = '0;
      freq_next = base_s2;
    end else if (integrator_sum[NCO_W] != integrator_sum[NCO_W-1]) begin
      freq_next = word_at_limit;
    end else begin
      freq_next = word_exact;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integrator_q <= '0;
    end else if (valid_s2) begin
      integrator_q <= integrator_next;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      freq_s3 <= freq_next;
    end
  end

  // Integrator of each block, reported with its word
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      integrator_s3 <= integrator_next;
    end
    if (valid_s3) begin
      integrator_s4 <= integrator_s3;
    end
    if (valid_s4) begin
      integrator_s5 <= integrator_s4;
    end
    if (valid_s5) begin
      integrator_s6 <= integrator_s5;
    end
    if (valid_s6) begin
      integrator_s7 <= integrator_s6;
    end
    if (valid_s7) begin
      integrator_s8 <= integrator_s7;
    end
  end

  // Phase accumulator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulator_q <= '0;
    end else if (valid_s3) begin
      accumulator_q <= accumulator_q + (freq_s3 << LANE_W);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      start_phase_s4 <= accumulator_q;
      freq_s4 <= freq_s3;
    end
  end

  // Lane offsets
  always_ff @(posedge clk) begin
    if (valid_s4) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_offset_s5[lane] <= word_t'(lane) * freq_s4;
      end
      start_phase_s5 <= start_phase_s4;
      nco_s5.phase <= start_phase_s4[NCO_W-1-:PHASE_W];
      nco_s5.freq <= freq_s4;
    end
  end

  // Lane phases
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_sum[lane] = start_phase_s5 + lane_offset_s5[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_phase_s6[lane] <= lane_sum[lane][NCO_W-1-:PHASE_W];
      end
      nco_s6 <= nco_s5;
    end
  end

  // Derotation
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    fd_freq_lane u_lane (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(valid_s6),
        .in_phase(lane_phase_s6[lane]),
        .in_x    (block_s6.x[lane]),
        .in_y    (block_s6.y[lane]),
        .out_x   (foe_fs_block.x[lane]),
        .out_y   (foe_fs_block.y[lane])
    );
  end

  // Sideband and status
  always_ff @(posedge clk) begin
    if (valid_s6) begin
      nco_s7 <= nco_s6;
    end
    if (valid_s7) begin
      nco_s8 <= nco_s7;
    end
    if (valid_s8) begin
      foe_fs_tag <= tag_s8;
      foe_fs_nco <= nco_s8;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foe_ctrl_status   <= '0;
      foe_pm_integrator <= '0;
    end else begin
      if (valid_s8) begin
        foe_ctrl_status.freq <= nco_s8.freq;
        foe_pm_integrator <= integrator_s8;
      end
      foe_ctrl_status.search_done <= valid_s8 && land_s8;
    end
  end

endmodule
