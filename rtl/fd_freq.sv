// Frequency offset estimator. A 32-bit NCO steps by one frequency word per
// symbol, and the lane modules derotate both polarizations by the LANES phases
// of each block. The word is the configured base plus an integrator of the
// pilot frequency error that carrier recovery returns DELAY_FREQ blocks later,
// or the result of the frequency search once it lands.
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
    input  format_e                   ctrl_foe_format,
    output logic                      foe_fs_valid,
    output symbol_block_t             foe_fs_block,
    output block_tag_t                foe_fs_tag,
    output nco_tag_t                  foe_fs_nco,
    output foe_status_t               foe_ctrl_status,
    output logic          [NCO_W-1:0] foe_pm_integrator,
    output logic                      foe_ctrl_search_busy
);

  // Local sizes
  localparam int ERROR_W = 24;
  localparam int SHIFT_W = 5;
  localparam int ROUND_W = NCO_W + 1;
  localparam int WIDE_W = NCO_W + 2;

  // Settings type
  typedef struct packed {
    logic signed [NCO_W-1:0] freq_base;
    logic track_enable;
    logic [SHIFT_W-1:0] ki_shift;
  } settings_t;

  // Word types
  typedef logic [NCO_W-1:0] word_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  // Word limits
  localparam word_t WORD_MAX = {1'b0, {(NCO_W - 1) {1'b1}}};
  localparam word_t WORD_MIN = {1'b1, {(NCO_W - 1) {1'b0}}};

  // Wide sum to word
  function automatic word_t clamp_wide(input wide_t sum);
    return NCO_W'(fd_math_pkg::saturate(sum, NCO_W));
  endfunction

  // Word widening
  function automatic wide_t widen(input word_t word);
    return wide_t'($signed(word));
  endfunction

  // Rounded error, sign extended
  function automatic word_t round_error(input logic signed [ERROR_W-1:0] error,
                                        input logic [SHIFT_W-1:0] shift);
    logic signed [ROUND_W-1:0] biased;
    logic signed [ROUND_W-1:0] half;
    half   = (shift == '0) ? '0 : ROUND_W'(1) <<< (shift - 1'b1);
    biased = ROUND_W'(error) + half;
    return word_t'(biased >>> shift);
  endfunction

  // Settings copy
  settings_t settings_q;
  logic settings_load;
  logic signed [ERROR_W-1:0] buffer_freq_error;
  logic search_start;
  logic search_land;
  logic signed [NCO_W-1:0] search_result;
  logic result_pending_q;
  logic result_copied;

  // Stage registers
  logic valid_q1;
  logic valid_q2;
  logic valid_q3;
  logic valid_q4;
  logic valid_q5;
  logic valid_q6;
  logic valid_q7;
  logic valid_q8;

  // Block pipeline
  symbol_block_t block_q1;
  symbol_block_t block_q2;
  symbol_block_t block_q3;
  symbol_block_t block_q4;
  symbol_block_t block_q5;
  symbol_block_t block_q6;

  // Tag pipeline
  block_tag_t tag_q1;
  block_tag_t tag_q2;
  block_tag_t tag_q3;
  block_tag_t tag_q4;
  block_tag_t tag_q5;
  block_tag_t tag_q6;
  block_tag_t tag_q7;
  block_tag_t tag_q8;

  // Landing pipeline
  logic land_q1;
  logic land_q2;
  logic land_q3;
  logic land_q4;
  logic land_q5;
  logic land_q6;
  logic land_q7;
  logic land_q8;

  // Word stages
  word_t gain_q2;
  logic track_q2;
  word_t base_q2;
  word_t integrator_q;
  word_t integrator_d;
  logic signed [NCO_W:0] integrator_sum;
  word_t word_exact;
  word_t word_at_limit;
  word_t freq_d;
  word_t freq_q3;
  word_t accumulator_q;
  word_t start_phase_q4;
  word_t freq_q4;
  word_t [LANES-1:0] lane_offset_q5;
  word_t start_phase_q5;
  nco_tag_t nco_q5;
  word_t [LANES-1:0] lane_sum;
  logic [LANES-1:0][PHASE_W-1:0] lane_phase_q6;
  nco_tag_t nco_q6;
  nco_tag_t nco_q7;
  nco_tag_t nco_q8;
  word_t integrator_q3;
  word_t integrator_q4;
  word_t integrator_q5;
  word_t integrator_q6;
  word_t integrator_q7;
  word_t integrator_q8;

  // Configuration copy load
  assign settings_load = !rst_n || (eq_foe_valid && eq_foe_tag.commit);

  // Landed result pending until control's copy shows on ctrl_foe_cfg
  assign result_copied = ctrl_foe_cfg.freq_base == search_result;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_pending_q <= 1'b0;
    end else if (search_land) begin
      result_pending_q <= 1'b1;
    end else if (result_copied) begin
      result_pending_q <= 1'b0;
    end
  end

  // A search result landing on a marked block replaces the base, and a
  // commit that meets a pending result keeps it.
  always_ff @(posedge clk) begin
    if (search_land || (settings_load && result_pending_q)) begin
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
      .cfg_format   (ctrl_foe_format),
      .search_land  (search_land),
      .search_busy  (foe_ctrl_search_busy),
      .search_result(search_result)
  );

  // Pilot frequency error
  fd_freq_feedback u_feedback (
      .clk              (clk),
      .rst_n            (rst_n),
      .cpr_foe_freq     (cpr_foe_freq),
      .block_valid      (eq_foe_valid),
      .block_seq        (eq_foe_tag.seq),
      .buffer_freq_error(buffer_freq_error)
  );

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
      valid_q4 <= 1'b0;
      valid_q5 <= 1'b0;
      valid_q6 <= 1'b0;
      valid_q7 <= 1'b0;
      valid_q8 <= 1'b0;
      foe_fs_valid <= 1'b0;
      land_q1 <= 1'b0;
      land_q2 <= 1'b0;
      land_q3 <= 1'b0;
      land_q4 <= 1'b0;
      land_q5 <= 1'b0;
      land_q6 <= 1'b0;
      land_q7 <= 1'b0;
      land_q8 <= 1'b0;
    end else begin
      valid_q1 <= eq_foe_valid;
      valid_q2 <= valid_q1;
      valid_q3 <= valid_q2;
      valid_q4 <= valid_q3;
      valid_q5 <= valid_q4;
      valid_q6 <= valid_q5;
      valid_q7 <= valid_q6;
      valid_q8 <= valid_q7;
      foe_fs_valid <= valid_q8;
      land_q1 <= search_land;
      land_q2 <= land_q1;
      land_q3 <= land_q2;
      land_q4 <= land_q3;
      land_q5 <= land_q4;
      land_q6 <= land_q5;
      land_q7 <= land_q6;
      land_q8 <= land_q7;
    end
  end

  // Symbols wait for their phases
  always_ff @(posedge clk) begin
    if (eq_foe_valid) begin
      block_q1 <= eq_foe_block;
      tag_q1   <= eq_foe_tag;
    end
    if (valid_q1) begin
      block_q2 <= block_q1;
      tag_q2   <= tag_q1;
    end
    if (valid_q2) begin
      block_q3 <= block_q2;
      tag_q3   <= tag_q2;
    end
    if (valid_q3) begin
      block_q4 <= block_q3;
      tag_q4   <= tag_q3;
    end
    if (valid_q4) begin
      block_q5 <= block_q4;
      tag_q5   <= tag_q4;
    end
    if (valid_q5) begin
      block_q6 <= block_q5;
      tag_q6   <= tag_q5;
    end
    if (valid_q6) begin
      tag_q7 <= tag_q6;
    end
    if (valid_q7) begin
      tag_q8 <= tag_q7;
    end
  end

  // Loop gain
  always_ff @(posedge clk) begin
    if (valid_q1) begin
      gain_q2  <= round_error(buffer_freq_error, settings_q.ki_shift);
      track_q2 <= settings_q.track_enable;
      base_q2  <= settings_q.freq_base;
    end
  end

  // Integrator and frequency word
  // A landing search result clears the integrator. sat(base + sat(I + gain))
  // is taken as one three-input sum, with base plus the integrator limit
  // chosen when the integrator itself clamps. This keeps one carry chain in the
  // stage instead of two in series.
  always_comb begin
    integrator_sum = $signed({integrator_q[NCO_W-1], integrator_q}) +
        $signed({gain_q2[NCO_W-1], gain_q2});
    integrator_d =
        NCO_W'(fd_math_pkg::add_saturate($signed(integrator_q), $signed(gain_q2), NCO_W));
    word_exact = clamp_wide(widen(base_q2) + widen(integrator_q) + widen(gain_q2));
    word_at_limit = integrator_sum[NCO_W] ? clamp_wide(widen(base_q2) + widen(WORD_MIN)) :
        clamp_wide(widen(base_q2) + widen(WORD_MAX));
    if (!track_q2 || land_q2) begin
      integrator_d = '0;
      freq_d = base_q2;
    end else if (integrator_sum[NCO_W] != integrator_sum[NCO_W-1]) begin
      freq_d = word_at_limit;
    end else begin
      freq_d = word_exact;
    end
  end

  // Integrator register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integrator_q <= '0;
    end else if (valid_q2) begin
      integrator_q <= integrator_d;
    end
  end

  // Frequency word register
  always_ff @(posedge clk) begin
    if (valid_q2) begin
      freq_q3 <= freq_d;
    end
  end

  // Integrator of each block, reported with its word
  always_ff @(posedge clk) begin
    if (valid_q2) begin
      integrator_q3 <= integrator_d;
    end
    if (valid_q3) begin
      integrator_q4 <= integrator_q3;
    end
    if (valid_q4) begin
      integrator_q5 <= integrator_q4;
    end
    if (valid_q5) begin
      integrator_q6 <= integrator_q5;
    end
    if (valid_q6) begin
      integrator_q7 <= integrator_q6;
    end
    if (valid_q7) begin
      integrator_q8 <= integrator_q7;
    end
  end

  // Phase accumulator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulator_q <= '0;
    end else if (valid_q3) begin
      accumulator_q <= accumulator_q + (freq_q3 << LANE_W);
    end
  end

  // Start phase register
  always_ff @(posedge clk) begin
    if (valid_q3) begin
      start_phase_q4 <= accumulator_q;
      freq_q4 <= freq_q3;
    end
  end

  // Lane offsets
  always_ff @(posedge clk) begin
    if (valid_q4) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_offset_q5[lane] <= word_t'(lane) * freq_q4;
      end
      start_phase_q5 <= start_phase_q4;
      nco_q5.phase <= start_phase_q4[NCO_W-1-:PHASE_W];
      nco_q5.freq <= freq_q4;
    end
  end

  // Lane phases
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_sum[lane] = start_phase_q5 + lane_offset_q5[lane];
    end
  end

  // Lane phase register
  always_ff @(posedge clk) begin
    if (valid_q5) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_phase_q6[lane] <= lane_sum[lane][NCO_W-1-:PHASE_W];
      end
      nco_q6 <= nco_q5;
    end
  end

  // Lane derotation
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    fd_freq_lane u_lane (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(valid_q6),
        .in_phase(lane_phase_q6[lane]),
        .in_x    (block_q6.x[lane]),
        .in_y    (block_q6.y[lane]),
        .out_x   (foe_fs_block.x[lane]),
        .out_y   (foe_fs_block.y[lane])
    );
  end

  // Sideband and status
  always_ff @(posedge clk) begin
    if (valid_q6) begin
      nco_q7 <= nco_q6;
    end
    if (valid_q7) begin
      nco_q8 <= nco_q7;
    end
    if (valid_q8) begin
      foe_fs_tag <= tag_q8;
      foe_fs_nco <= nco_q8;
    end
  end

  // Status register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foe_ctrl_status   <= '0;
      foe_pm_integrator <= '0;
    end else begin
      if (valid_q8) begin
        foe_ctrl_status.freq <= nco_q8.freq;
        foe_pm_integrator <= integrator_q8;
      end
      foe_ctrl_status.search_done <= valid_q8 && land_q8;
    end
  end

endmodule
