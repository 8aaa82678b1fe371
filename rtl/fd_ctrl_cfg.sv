// Shadow and active configuration registers. APB writes land in the shadows,
// and a commit copies every shadow into the active set in one cycle. One-shot
// command fields clear in the shadow when they are copied and in the active set
// when the commit finishes, and range-limited fields are clamped on write.
module fd_ctrl_cfg
  import fd_pkg::*;
  import fd_ctrl_pkg::*;
  import fd_ctrl_acq_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       apb_cfg_write,
    input  reg_addr_t  apb_cfg_addr,
    input  reg_word_t  apb_cfg_wdata,
    input  reg_strb_t  apb_cfg_wstrb,
    input  logic       commit_cfg_copy,
    input  logic       commit_cfg_finish,
    input  logic       commit_cfg_reload,
    input  logic       commit_cfg_scan,
    input  reg_word_t  scan_cfg_beta,
    input  logic       search_cfg_load,
    input  reg_word_t  search_cfg_freq,
    input  logic       acq_cfg_write,
    input  acq_write_t acq_cfg_fields,
    output cfg_set_t   cfg_active,
    output reg_word_t  cfg_regs_read_word,
    output logic       cfg_regs_read_hit
);

  // Shadow and active sets
  cfg_set_t shadow_q;
  cfg_set_t shadow_base;
  cfg_set_t shadow_d;
  logic shadow_enable;
  cfg_set_t active_q;
  cfg_set_t active_d;
  logic active_enable;
  reg_addr_t word_addr;
  reg_word_t merged_word;
  logic write_hit;

  // Register views
  function automatic logic cfg_hit(reg_addr_t addr);
    unique case (addr)
      ADDR_FE_CONTROL, ADDR_FE_SKEW_INT, ADDR_FE_SKEW_FRAC, ADDR_FE_POWER_TARGET: return 1'b1;
      ADDR_CDC_BETA, ADDR_CDC_SCAN_BLOCKS, ADDR_CDC_COMMAND: return 1'b1;
      ADDR_CDC_SCAN_MIN, ADDR_CDC_SCAN_MAX, ADDR_CDC_SCAN_COARSE, ADDR_CDC_SCAN_FINE: return 1'b1;
      ADDR_TR_CONTROL, ADDR_TR_GAIN: return 1'b1;
      ADDR_EQ_CONTROL, ADDR_EQ_MU, ADDR_EQ_GUARD, ADDR_EQ_COMMAND: return 1'b1;
      ADDR_FOE_FREQ_BASE, ADDR_FOE_CONTROL, ADDR_FOE_SEARCH_COARSE: return 1'b1;
      ADDR_FOE_SEARCH_FINE, ADDR_FOE_COMMAND: return 1'b1;
      ADDR_FS_LOCK, ADDR_FRAME_FORMAT, ADDR_FRAME_SEED_X, ADDR_FRAME_SEED_Y: return 1'b1;
      ADDR_FRAME_CPR, ADDR_FRAME_DEMAP: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Register readback
  function automatic reg_word_t cfg_word(reg_addr_t addr, cfg_set_t cfg);
    reg_word_t word;
    word = '0;
    unique case (addr)
      ADDR_FE_CONTROL: begin
        word[0] = cfg.fe.dc_enable;
        word[1] = cfg.fe.gain_enable;
        word[2] = cfg.fe.orth_enable;
        word[11:8] = cfg.fe.dc_shift;
        word[15:12] = cfg.fe.gain_shift;
        word[19:16] = cfg.fe.orth_shift;
      end
      ADDR_FE_SKEW_INT: begin
        for (int tributary = 0; tributary < 4; tributary++) begin
          word[8*tributary+:3] = cfg.fe.skew_int[tributary];
        end
      end
      ADDR_FE_SKEW_FRAC: begin
        for (int tributary = 0; tributary < 4; tributary++) begin
          word[8*tributary+:6] = cfg.fe.skew_frac[tributary];
        end
      end
      ADDR_FE_POWER_TARGET: word[23:0] = cfg.fe.power_target;
      ADDR_CDC_BETA: word = cfg.cdc.beta;
      ADDR_CDC_SCAN_BLOCKS: word[15:0] = cfg.cdc.scan_blocks;
      ADDR_CDC_COMMAND: word[0] = cfg.cdc.scan_start;
      ADDR_CDC_SCAN_MIN: word = cfg.cdc.scan_min;
      ADDR_CDC_SCAN_MAX: word = cfg.cdc.scan_max;
      ADDR_CDC_SCAN_COARSE: word[SCAN_STEP_W-1:0] = cfg.cdc.scan_coarse;
      ADDR_CDC_SCAN_FINE: word[SCAN_STEP_W-1:0] = cfg.cdc.scan_fine;
      ADDR_TR_CONTROL: begin
        word[0] = cfg.tr.loop_enable;
        word[1] = cfg.tr.track;
        word[2] = cfg.tr.centroid_enable;
      end
      ADDR_TR_GAIN: begin
        word[4:0]   = cfg.tr.kp_shift_acq;
        word[12:8]  = cfg.tr.ki_shift_acq;
        word[20:16] = cfg.tr.kp_shift_trk;
        word[28:24] = cfg.tr.ki_shift_trk;
      end
      ADDR_EQ_CONTROL: begin
        word[1:0] = cfg.eq.mode;
        word[4]   = cfg.eq.freeze;
        word[5]   = cfg.eq.guard_enable;
        word[6]   = cfg.eq.center_enable;
      end
      ADDR_EQ_MU: begin
        word[4:0]   = cfg.eq.mu_shift_cma;
        word[12:8]  = cfg.eq.mu_shift_rde;
        word[20:16] = cfg.eq.mu_shift_dd;
      end
      ADDR_EQ_GUARD: begin
        word[15:0]  = cfg.eq.guard_threshold;
        word[23:16] = cfg.eq.guard_blocks;
      end
      ADDR_EQ_COMMAND: begin
        word[0]   = cfg.eq.tap_init;
        word[1]   = cfg.eq.row_exchange;
        word[2]   = cfg.eq.y_reload;
        word[7:4] = cfg.eq.y_shift;
      end
      ADDR_FOE_FREQ_BASE: word = cfg.foe.freq_base;
      ADDR_FOE_CONTROL: begin
        word[0] = cfg.foe.track_enable;
        word[12:8] = cfg.foe.ki_shift;
      end
      ADDR_FOE_SEARCH_COARSE: word[23:0] = cfg.foe.search_coarse;
      ADDR_FOE_SEARCH_FINE: word[23:0] = cfg.foe.search_fine;
      ADDR_FOE_COMMAND: word[0] = cfg.foe.search_start;
      ADDR_FS_LOCK: begin
        word[3:0]   = cfg.fs.lock_hits;
        word[11:8]  = cfg.fs.unlock_misses;
        word[23:16] = cfg.fs.threshold;
      end
      ADDR_FRAME_FORMAT: begin
        word[1:0]  = cfg.frame.format;
        word[15:8] = cfg.frame.spacing;
        word[16]   = cfg.frame.blind;
      end
      ADDR_FRAME_SEED_X: word[14:0] = cfg.frame.seed_x;
      ADDR_FRAME_SEED_Y: word[14:0] = cfg.frame.seed_y;
      ADDR_FRAME_CPR: begin
        word[1:0] = cfg.frame.avg_m;
        word[7:4] = cfg.frame.window_n;
        word[9:8] = cfg.frame.ml_stages;
        word[12]  = cfg.frame.bps_16;
        word[13]  = cfg.frame.triangular;
      end
      ADDR_FRAME_DEMAP: begin
        word[3:0] = cfg.frame.noise_shift;
        word[7:4] = cfg.frame.llr_shift;
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  // Range clamps
  function automatic logic [1:0] clamp_two(logic [1:0] value);
    return (value == 2'd3) ? 2'd2 : value;
  endfunction

  // Field clamps
  function automatic logic [3:0] clamp_count(logic [3:0] value);
    return (value < 4'(LOCK_COUNT_MIN)) ? 4'(LOCK_COUNT_MIN) : value;
  endfunction

  function automatic logic [SPACING_W-1:0] clamp_spacing(logic [SPACING_W-1:0] value);
    logic [SPACING_W-1:0] clamped;
    if (value < SPACING_W'(SPACING_MIN)) begin
      clamped = SPACING_W'(SPACING_MIN);
    end else if (value > SPACING_W'(SPACING_MAX)) begin
      clamped = SPACING_W'(SPACING_MAX);
    end else begin
      clamped = value;
    end
    return clamped;
  endfunction

  // Shadow write
  assign word_addr = apb_cfg_addr;
  assign write_hit = apb_cfg_write & cfg_hit(word_addr);

  // Shadow next state
  always_comb begin
    shadow_base = commit_cfg_copy ? clear_one_shots(shadow_q) : shadow_q;
    shadow_d = shadow_base;
    merged_word = merge_bytes(cfg_word(word_addr, shadow_base), apb_cfg_wdata, apb_cfg_wstrb);
    if (write_hit) begin
      unique case (word_addr)
        ADDR_FE_CONTROL: begin
          shadow_d.fe.dc_enable = merged_word[0];
          shadow_d.fe.gain_enable = merged_word[1];
          shadow_d.fe.orth_enable = merged_word[2];
          shadow_d.fe.dc_shift = merged_word[11:8];
          shadow_d.fe.gain_shift = merged_word[15:12];
          shadow_d.fe.orth_shift = merged_word[19:16];
        end
        ADDR_FE_SKEW_INT: begin
          for (int tributary = 0; tributary < 4; tributary++) begin
            shadow_d.fe.skew_int[tributary] = merged_word[8*tributary+:3];
          end
        end
        ADDR_FE_SKEW_FRAC: begin
          for (int tributary = 0; tributary < 4; tributary++) begin
            shadow_d.fe.skew_frac[tributary] = merged_word[8*tributary+:6];
          end
        end
        ADDR_FE_POWER_TARGET: shadow_d.fe.power_target = merged_word[23:0];
        ADDR_CDC_BETA: shadow_d.cdc.beta = merged_word;
        ADDR_CDC_SCAN_BLOCKS: shadow_d.cdc.scan_blocks = merged_word[15:0];
        ADDR_CDC_COMMAND: shadow_d.cdc.scan_start = merged_word[0];
        ADDR_CDC_SCAN_MIN: shadow_d.cdc.scan_min = merged_word;
        ADDR_CDC_SCAN_MAX: shadow_d.cdc.scan_max = merged_word;
        ADDR_CDC_SCAN_COARSE: shadow_d.cdc.scan_coarse = merged_word[SCAN_STEP_W-1:0];
        ADDR_CDC_SCAN_FINE: shadow_d.cdc.scan_fine = merged_word[SCAN_STEP_W-1:0];
        ADDR_TR_CONTROL: begin
          shadow_d.tr.loop_enable = merged_word[0];
          shadow_d.tr.track = merged_word[1];
          shadow_d.tr.centroid_enable = merged_word[2];
        end
        ADDR_TR_GAIN: begin
          shadow_d.tr.kp_shift_acq = merged_word[4:0];
          shadow_d.tr.ki_shift_acq = merged_word[12:8];
          shadow_d.tr.kp_shift_trk = merged_word[20:16];
          shadow_d.tr.ki_shift_trk = merged_word[28:24];
        end
        ADDR_EQ_CONTROL: begin
          shadow_d.eq.mode = eq_mode_e'(clamp_two(merged_word[1:0]));
          shadow_d.eq.freeze = merged_word[4];
          shadow_d.eq.guard_enable = merged_word[5];
          shadow_d.eq.center_enable = merged_word[6];
        end
        ADDR_EQ_MU: begin
          shadow_d.eq.mu_shift_cma = merged_word[4:0];
          shadow_d.eq.mu_shift_rde = merged_word[12:8];
          shadow_d.eq.mu_shift_dd  = merged_word[20:16];
        end
        ADDR_EQ_GUARD: begin
          shadow_d.eq.guard_threshold = merged_word[15:0];
          shadow_d.eq.guard_blocks = merged_word[23:16];
        end
        ADDR_EQ_COMMAND: begin
          shadow_d.eq.tap_init = merged_word[0];
          shadow_d.eq.row_exchange = merged_word[1];
          shadow_d.eq.y_reload = merged_word[2];
          shadow_d.eq.y_shift = merged_word[7:4];
        end
        ADDR_FOE_FREQ_BASE: shadow_d.foe.freq_base = merged_word;
        ADDR_FOE_CONTROL: begin
          shadow_d.foe.track_enable = merged_word[0];
          shadow_d.foe.ki_shift = merged_word[12:8];
        end
        ADDR_FOE_SEARCH_COARSE: shadow_d.foe.search_coarse = merged_word[SEARCH_STEP_W-1:0];
        ADDR_FOE_SEARCH_FINE: shadow_d.foe.search_fine = merged_word[SEARCH_STEP_W-1:0];
        ADDR_FOE_COMMAND: shadow_d.foe.search_start = merged_word[0];
        ADDR_FS_LOCK: begin
          shadow_d.fs.lock_hits = clamp_count(merged_word[3:0]);
          shadow_d.fs.unlock_misses = clamp_count(merged_word[11:8]);
          shadow_d.fs.threshold = merged_word[23:16];
        end
        ADDR_FRAME_FORMAT: begin
          // The equalizer's ring set follows the frame format, so both copies are written.
          shadow_d.frame.format = format_e'(clamp_two(merged_word[1:0]));
          shadow_d.eq.format = format_e'(clamp_two(merged_word[1:0]));
          shadow_d.frame.spacing = clamp_spacing(merged_word[15:8]);
          shadow_d.frame.blind = merged_word[16];
        end
        ADDR_FRAME_SEED_X: shadow_d.frame.seed_x = merged_word[PRBS_W-1:0];
        ADDR_FRAME_SEED_Y: shadow_d.frame.seed_y = merged_word[PRBS_W-1:0];
        ADDR_FRAME_CPR: begin
          shadow_d.frame.avg_m = clamp_two(merged_word[1:0]);
          shadow_d.frame.window_n = merged_word[7:4];
          shadow_d.frame.ml_stages = clamp_two(merged_word[9:8]);
          shadow_d.frame.bps_16 = merged_word[12];
          shadow_d.frame.triangular = merged_word[13];
        end
        ADDR_FRAME_DEMAP: begin
          shadow_d.frame.noise_shift = merged_word[3:0];
          shadow_d.frame.llr_shift   = merged_word[7:4];
        end
        default: ;
      endcase
    end

    // Sequencer fields win over an APB write to the same register.
    if (acq_cfg_write) begin
      if (acq_cfg_fields.scan_start) begin
        shadow_d.cdc.scan_start = 1'b1;
      end
      if (acq_cfg_fields.timing_loop_write) begin
        shadow_d.tr.loop_enable = acq_cfg_fields.timing_loop;
      end
      if (acq_cfg_fields.timing_track_write) begin
        shadow_d.tr.track = acq_cfg_fields.timing_track;
      end
      if (acq_cfg_fields.freeze_write) begin
        shadow_d.eq.freeze = acq_cfg_fields.freeze;
      end
      if (acq_cfg_fields.tap_init) begin
        shadow_d.eq.tap_init = 1'b1;
      end
      if (acq_cfg_fields.mode_write) begin
        shadow_d.eq.mode = acq_cfg_fields.mode;
      end
      if (acq_cfg_fields.foe_track_write) begin
        shadow_d.foe.track_enable = acq_cfg_fields.foe_track;
      end
      if (acq_cfg_fields.search_start) begin
        shadow_d.foe.search_start = 1'b1;
      end
      if (acq_cfg_fields.row_exchange) begin
        shadow_d.eq.row_exchange = 1'b1;
      end
      if (acq_cfg_fields.y_shift_write) begin
        shadow_d.eq.y_shift = acq_cfg_fields.y_shift;
      end
    end

    // Results from the datapath win over a write in the same cycle.
    if (commit_cfg_scan) begin
      shadow_d.cdc.beta = scan_cfg_beta;
    end
    if (search_cfg_load) begin
      shadow_d.foe.freq_base = search_cfg_freq;
    end
  end

  assign shadow_enable = write_hit | commit_cfg_copy | commit_cfg_scan | search_cfg_load
                         | acq_cfg_write;

  // Shadow register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= CFG_RESET;
    end else if (shadow_enable) begin
      shadow_q <= shadow_d;
    end
  end

  // Active copy
  always_comb begin
    if (commit_cfg_copy) begin
      active_d = shadow_q;
    end else if (commit_cfg_finish) begin
      active_d = clear_one_shots(active_q);
    end else begin
      active_d = active_q;
    end
    if (commit_cfg_reload) begin
      active_d.eq.y_reload = 1'b1;
    end
    if (commit_cfg_scan) begin
      active_d.cdc.beta = scan_cfg_beta;
    end
    if (search_cfg_load) begin
      active_d.foe.freq_base = search_cfg_freq;
    end
  end

  assign active_enable = commit_cfg_copy | commit_cfg_finish | commit_cfg_reload | commit_cfg_scan
                         | search_cfg_load;

  // Active register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= CFG_RESET;
    end else if (active_enable) begin
      active_q <= active_d;
    end
  end

  assign cfg_active = active_q;

  // Read view
  assign cfg_regs_read_hit = cfg_hit(word_addr);
  assign cfg_regs_read_word = cfg_word(word_addr, shadow_q);

endmodule
