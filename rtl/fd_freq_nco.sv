// Estimator word and NCO. The configuration copy, the tracking integrator and
// the saturating frequency word feed a phase accumulator that steps by LANES
// words a block, and each lane's phase is the block's start phase plus lane
// times the word. The block and its tag wait beside these stages for the lanes.
module fd_freq_nco
  import fd_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   eq_foe_valid,
    input  symbol_block_t                          eq_foe_block,
    input  block_tag_t                             eq_foe_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    // The search steps go to the search engine
    input  foe_cfg_t                               ctrl_foe_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   ctrl_foe_copied,
    input  logic                                   search_land,
    input  logic signed   [NCO_W-1:0]              search_result,
    input  logic signed   [     23:0]              buffer_freq_error,
    output logic                                   search_start,
    output logic                                   lane_valid,
    output logic          [LANES-1:0][PHASE_W-1:0] lane_phase,
    output symbol_block_t                          lane_block,
    output logic                                   foe_fs_valid,
    output block_tag_t                             foe_fs_tag,
    output nco_tag_t                               foe_fs_nco,
    output foe_status_t                            foe_ctrl_status,
    output logic          [NCO_W-1:0]              foe_pm_integrator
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

  // Settings after reset, the register reset values
  localparam settings_t SETTINGS_RESET = '{freq_base: '0, track_enable: 1'b1, ki_shift: 5'd8};

  // Stage counts
  localparam int STAGES = 8;
  localparam int BLOCK_STAGES = 6;
  localparam int REPORT_FIRST = 3;
  localparam int NCO_FIRST = 5;
  localparam int LANE_STAGE = 6;

  // Settings copy
  settings_t settings_q;
  logic reload_q;
  logic settings_load;
  logic result_pending_q;

  // Stage pipelines, index 1 holding what the first stage holds
  logic [STAGES:1] valid_q;
  logic [STAGES:1] stage_load;
  logic [STAGES:1] land_q;
  logic [STAGES:1] start_q;
  symbol_block_t [BLOCK_STAGES:1] block_q;
  block_tag_t [STAGES:1] tag_q;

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
  word_t [LANES-1:0] lane_sum;
  logic [LANES-1:0][PHASE_W-1:0] lane_phase_q6;
  nco_tag_t [STAGES:NCO_FIRST] nco_q;
  word_t [STAGES:REPORT_FIRST] integrator_report_q;

  // The copy loads the active settings in the first cycle after reset, so it
  // starts from what control holds, and from then on at each marked block.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reload_q <= 1'b1;
    end else begin
      reload_q <= 1'b0;
    end
  end

  assign settings_load = reload_q || (eq_foe_valid && eq_foe_tag.commit);

  // Landed result pending until control copies it into FOE_FREQ_BASE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_pending_q <= 1'b0;
    end else if (search_land) begin
      result_pending_q <= 1'b1;
    end else if (ctrl_foe_copied) begin
      result_pending_q <= 1'b0;
    end
  end

  // A search result landing on a marked block replaces the base, and a
  // commit that meets a pending result keeps it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_q <= SETTINGS_RESET;
    end else begin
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
  end

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      land_q <= '0;
      start_q <= '0;
      foe_fs_valid <= 1'b0;
    end else begin
      valid_q[1] <= eq_foe_valid;
      land_q[1]  <= search_land;
      start_q[1] <= search_start;
      for (int stage = 2; stage <= STAGES; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
        land_q[stage]  <= land_q[stage-1];
        start_q[stage] <= start_q[stage-1];
      end
      foe_fs_valid <= valid_q[STAGES];
    end
  end

  // Each stage loads when the stage before it holds a block
  assign stage_load = {valid_q[STAGES-1:1], eq_foe_valid};

  // Symbols wait for their phases
  always_ff @(posedge clk) begin
    if (stage_load[1]) begin
      block_q[1] <= eq_foe_block;
      tag_q[1]   <= eq_foe_tag;
    end
    for (int stage = 2; stage <= STAGES; stage++) begin
      if (stage_load[stage]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
    for (int stage = 2; stage <= BLOCK_STAGES; stage++) begin
      if (stage_load[stage]) begin
        block_q[stage] <= block_q[stage-1];
      end
    end
  end

  // Loop gain
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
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
    if (!track_q2 || land_q[2]) begin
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
    end else if (valid_q[2]) begin
      integrator_q <= integrator_d;
    end
  end

  // Frequency word register
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      freq_q3 <= freq_d;
    end
  end

  // Integrator of each block, reported with its word
  always_ff @(posedge clk) begin
    if (valid_q[REPORT_FIRST-1]) begin
      integrator_report_q[REPORT_FIRST] <= integrator_d;
    end
    for (int stage = REPORT_FIRST + 1; stage <= STAGES; stage++) begin
      if (stage_load[stage]) begin
        integrator_report_q[stage] <= integrator_report_q[stage-1];
      end
    end
  end

  // Phase accumulator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulator_q <= '0;
    end else if (valid_q[3]) begin
      accumulator_q <= accumulator_q + (freq_q3 << LANE_W);
    end
  end

  // Start phase register
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      start_phase_q4 <= accumulator_q;
      freq_q4 <= freq_q3;
    end
  end

  // Lane offsets
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_offset_q5[lane] <= word_t'(lane) * freq_q4;
      end
      start_phase_q5 <= start_phase_q4;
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
    if (valid_q[5]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_phase_q6[lane] <= lane_sum[lane][NCO_W-1-:PHASE_W];
      end
    end
  end

  // Sideband of each block
  always_ff @(posedge clk) begin
    if (valid_q[NCO_FIRST-1]) begin
      nco_q[NCO_FIRST].phase <= start_phase_q4[NCO_W-1-:PHASE_W];
      nco_q[NCO_FIRST].freq  <= freq_q4;
    end
    for (int stage = NCO_FIRST + 1; stage <= STAGES; stage++) begin
      if (stage_load[stage]) begin
        nco_q[stage] <= nco_q[stage-1];
      end
    end
  end

  // Lane inputs
  assign lane_valid   = valid_q[LANE_STAGE];
  assign lane_phase   = lane_phase_q6;
  assign lane_block   = block_q[LANE_STAGE];

  // Search start on a marked block
  assign search_start = eq_foe_valid && eq_foe_tag.commit && ctrl_foe_cfg.search_start;

  // Output sideband
  always_ff @(posedge clk) begin
    if (valid_q[STAGES]) begin
      foe_fs_tag <= tag_q[STAGES];
      foe_fs_nco <= nco_q[STAGES];
    end
  end

  // Status register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foe_ctrl_status   <= '0;
      foe_pm_integrator <= '0;
    end else begin
      if (valid_q[STAGES]) begin
        foe_ctrl_status.freq <= nco_q[STAGES].freq;
        foe_pm_integrator <= integrator_report_q[STAGES];
      end
      foe_ctrl_status.search_started <= valid_q[STAGES] && start_q[STAGES];
      foe_ctrl_status.search_done <= valid_q[STAGES] && land_q[STAGES];
    end
  end

endmodule
