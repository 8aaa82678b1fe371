// Control register map
package fd_ctrl_pkg;
  import fd_pkg::*;

  // Register word
  localparam int ADDR_W = 12;
  localparam int REG_W = 32;
  localparam int STRB_W = REG_W / 8;

  typedef logic [ADDR_W-1:0] reg_addr_t;
  typedef logic [REG_W-1:0] reg_word_t;
  typedef logic [STRB_W-1:0] reg_strb_t;

  // Identification and control
  localparam reg_addr_t ADDR_ID = 12'h000;
  localparam reg_addr_t ADDR_LANES = 12'h004;
  localparam reg_addr_t ADDR_CONTROL = 12'h008;
  localparam reg_addr_t ADDR_COMMIT = 12'h00C;

  // Interrupts and status
  localparam reg_addr_t ADDR_STATUS = 12'h040;
  localparam reg_addr_t ADDR_IRQ_STATUS = 12'h044;
  localparam reg_addr_t ADDR_IRQ_ENABLE = 12'h048;
  localparam reg_addr_t ADDR_LOS_THRESHOLD = 12'h04C;
  localparam reg_addr_t ADDR_LOS_COUNT = 12'h050;

  // Shadowed configuration
  localparam reg_addr_t ADDR_FE_CONTROL = 12'h100;
  localparam reg_addr_t ADDR_FE_SKEW_INT = 12'h104;
  localparam reg_addr_t ADDR_FE_SKEW_FRAC = 12'h108;
  localparam reg_addr_t ADDR_FE_POWER_TARGET = 12'h10C;
  localparam reg_addr_t ADDR_CDC_BETA = 12'h140;
  localparam reg_addr_t ADDR_CDC_SCAN_BLOCKS = 12'h144;
  localparam reg_addr_t ADDR_CDC_COMMAND = 12'h148;
  localparam reg_addr_t ADDR_CDC_SCAN_MIN = 12'h14C;
  localparam reg_addr_t ADDR_CDC_SCAN_MAX = 12'h150;
  localparam reg_addr_t ADDR_CDC_SCAN_COARSE = 12'h154;
  localparam reg_addr_t ADDR_CDC_SCAN_FINE = 12'h158;
  localparam reg_addr_t ADDR_TR_CONTROL = 12'h180;
  localparam reg_addr_t ADDR_TR_GAIN = 12'h184;
  localparam reg_addr_t ADDR_EQ_CONTROL = 12'h1C0;
  localparam reg_addr_t ADDR_EQ_MU = 12'h1C4;
  localparam reg_addr_t ADDR_EQ_GUARD = 12'h1C8;
  localparam reg_addr_t ADDR_EQ_COMMAND = 12'h1CC;
  localparam reg_addr_t ADDR_FOE_FREQ_BASE = 12'h200;
  localparam reg_addr_t ADDR_FOE_CONTROL = 12'h204;
  localparam reg_addr_t ADDR_FOE_SEARCH_COARSE = 12'h208;
  localparam reg_addr_t ADDR_FOE_SEARCH_FINE = 12'h20C;
  localparam reg_addr_t ADDR_FOE_COMMAND = 12'h210;
  localparam reg_addr_t ADDR_FS_LOCK = 12'h240;
  localparam reg_addr_t ADDR_FRAME_FORMAT = 12'h244;
  localparam reg_addr_t ADDR_FRAME_SEED_X = 12'h248;
  localparam reg_addr_t ADDR_FRAME_SEED_Y = 12'h24C;
  localparam reg_addr_t ADDR_FRAME_CPR = 12'h250;
  localparam reg_addr_t ADDR_FRAME_DEMAP = 12'h254;

  // Status readbacks
  localparam reg_addr_t ADDR_FE_POWER = 12'h300;
  localparam reg_addr_t ADDR_CDC_STATUS = 12'h304;
  localparam reg_addr_t ADDR_CDC_SCAN_BETA = 12'h308;
  localparam reg_addr_t ADDR_TR_CLOCK_OFFSET = 12'h30C;
  localparam reg_addr_t ADDR_TR_OVERFLOW_COUNT = 12'h310;
  localparam reg_addr_t ADDR_EQ_CENTROID = 12'h314;
  localparam reg_addr_t ADDR_EQ_SINGULARITY_COUNT = 12'h318;
  localparam reg_addr_t ADDR_FOE_FREQ = 12'h31C;
  localparam reg_addr_t ADDR_FS_STATUS = 12'h320;
  localparam reg_addr_t ADDR_CPR_SLIP_COUNT = 12'h324;

  // Identification value
  localparam reg_word_t ID_VALUE = 32'h4644_0100;

  // STATUS bits
  localparam int STATUS_COMMIT_BUSY = 0;
  localparam int STATUS_COMMIT_PENDING = 1;
  localparam int STATUS_LOS = 2;
  localparam int STATUS_FRAME_LOCK = 3;
  localparam int STATUS_SOFT_RESET = 4;
  localparam int STATUS_RELOAD_PENDING = 5;
  localparam int STATUS_SEARCH_BUSY = 6;
  localparam int STATUS_SCAN_PENDING = 7;
  localparam int STATUS_ACQ_STEP = 8;

  // IRQ_STATUS and IRQ_ENABLE bits
  localparam int IRQ_LOS_SET = 0;
  localparam int IRQ_LOS_CLEAR = 1;
  localparam int IRQ_FRAME_LOCK = 2;
  localparam int IRQ_FRAME_UNLOCK = 3;
  localparam int IRQ_TR_OVERFLOW = 4;
  localparam int IRQ_EQ_SINGULARITY = 5;
  localparam int IRQ_COMMIT_DONE = 6;
  localparam int IRQ_CPR_SLIP = 7;
  localparam int IRQ_CDC_SCAN_DONE = 8;
  localparam int IRQ_FOE_SEARCH_DONE = 9;
  localparam int IRQ_ACQ_DONE = 10;
  localparam int IRQ_ACQ_TIMEOUT = 11;
  localparam int IRQ_EQ_HEADER = 12;
  localparam int IRQ_W = 13;

  // Interrupt vector
  typedef logic [IRQ_W-1:0] irq_vec_t;

  localparam irq_vec_t IRQ_IMPLEMENTED = 13'h1FFF;

  // Event counters
  localparam int EVENT_COUNT_W = 16;

  typedef logic [EVENT_COUNT_W-1:0] event_count_t;

  // Loss of signal
  localparam int LOS_COUNT_W = 16;
  localparam int LOS_IDLE_CYCLES = 4096;
  localparam int LOS_IDLE_W = $clog2(LOS_IDLE_CYCLES);
  localparam int LOS_THRESHOLD_W = 16;
  localparam int LOS_SAMPLE_SHIFT = LANE_W + 3;
  localparam logic [LOS_THRESHOLD_W-1:0] LOS_THRESHOLD_RESET = 16'd64;
  localparam logic [LOS_COUNT_W-1:0] LOS_COUNT_RESET = 16'd64;

  // Commit sequencer
  localparam int START_CYCLES = 8;
  localparam int PREPARE_GUARD_CYCLES = 4;
  localparam int SEQUENCE_COUNT_W = 3;

  // Commit sequencer states
  typedef enum logic [2:0] {
    COMMIT_START   = 3'd0,
    COMMIT_IDLE    = 3'd1,
    COMMIT_PREPARE = 3'd2,
    COMMIT_ARMED   = 3'd3,
    COMMIT_MARKED  = 3'd4,
    COMMIT_HOLD    = 3'd5
  } commit_state_e;

  // Configuration bundle of all units
  typedef struct packed {
    fe_cfg_t fe;
    cdc_cfg_t cdc;
    tr_cfg_t tr;
    eq_cfg_t eq;
    foe_cfg_t foe;
    fs_cfg_t fs;
    frame_cfg_t frame;
  } cfg_set_t;

  // Field limits
  localparam int LOCK_COUNT_MIN = 1;
  localparam int SEARCH_STEP_W = 24;
  localparam int SCAN_STEP_W = 24;

  // Register reset values
  localparam fe_cfg_t FE_CFG_RESET = '{
      skew_int: '0,
      skew_frac: '0,
      dc_enable: 1'b1,
      gain_enable: 1'b1,
      orth_enable: 1'b1,
      dc_shift: 4'd8,
      gain_shift: 4'd8,
      orth_shift: 4'd8,
      power_target: 24'h04_0000
  };

  // The scan range scales with the FFT, because beta is per squared bin.
  localparam cdc_cfg_t CDC_CFG_RESET = '{
      beta: '0,
      scan_blocks: 16'd16,
      scan_start: 1'b0,
      scan_min: 32'(-((1 << 30) / FFT_N)),
      scan_max: 32'(31 * ((1 << 25) / FFT_N)),
      scan_coarse: SCAN_STEP_W'((1 << 25) / FFT_N),
      scan_fine: SCAN_STEP_W'((1 << 22) / FFT_N)
  };

  // Reset configuration
  localparam tr_cfg_t TR_CFG_RESET = '{
      loop_enable: 1'b1,
      track: 1'b0,
      centroid_enable: 1'b0,
      kp_shift_acq: 5'd3,
      ki_shift_acq: 5'd8,
      kp_shift_trk: 5'd5,
      ki_shift_trk: 5'd12
  };

  localparam eq_cfg_t EQ_CFG_RESET = '{
      mode: EQ_CMA,
      format: FMT_QPSK,
      freeze: 1'b0,
      tap_init: 1'b0,
      row_exchange: 1'b0,
      y_shift: 4'sd0,
      y_reload: 1'b0,
      mu_shift_cma: 5'd8,
      mu_shift_rde: 5'd8,
      mu_shift_dd: 5'd11,
      guard_enable: 1'b1,
      guard_threshold: 16'h8000,
      guard_blocks: 8'd64,
      center_enable: 1'b1
  };

  localparam foe_cfg_t FOE_CFG_RESET = '{
      freq_base: '0,
      track_enable: 1'b1,
      ki_shift: 5'd8,
      search_start: 1'b0,
      search_coarse: 24'h45_1EB5,
      search_fine: 24'h06_E978
  };

  localparam fs_cfg_t FS_CFG_RESET = '{lock_hits: 4'd2, unlock_misses: 4'd3, threshold: 8'h40};

  localparam frame_cfg_t FRAME_CFG_RESET = '{
      format: FMT_QPSK,
      spacing: 8'd32,
      seed_x: SEED_X_DEFAULT,
      seed_y: SEED_Y_DEFAULT,
      blind: 1'b0,
      avg_m: 2'd1,
      window_n: 4'd7,
      ml_stages: 2'd0,
      bps_16: 1'b0,
      triangular: 1'b0,
      noise_shift: 4'd4,
      llr_shift: 4'd4
  };

  localparam cfg_set_t CFG_RESET = '{
      fe: FE_CFG_RESET,
      cdc: CDC_CFG_RESET,
      tr: TR_CFG_RESET,
      eq: EQ_CFG_RESET,
      foe: FOE_CFG_RESET,
      fs: FS_CFG_RESET,
      frame: FRAME_CFG_RESET
  };

  // One-shot fields clear after the copy and after the commit.
  function automatic cfg_set_t clear_one_shots(cfg_set_t cfg);
    cfg_set_t cleared;
    cleared = cfg;
    cleared.cdc.scan_start = 1'b0;
    cleared.eq.tap_init = 1'b0;
    cleared.eq.row_exchange = 1'b0;
    cleared.eq.y_shift = 4'sd0;
    cleared.eq.y_reload = 1'b0;
    cleared.foe.search_start = 1'b0;
    return cleared;
  endfunction

  // Byte-strobe merge
  function automatic reg_word_t merge_bytes(reg_word_t old_word, reg_word_t new_word,
                                            reg_strb_t strobe);
    reg_word_t merged;
    for (int byte_index = 0; byte_index < STRB_W; byte_index++) begin
      merged[8*byte_index+:8] = strobe[byte_index] ? new_word[8*byte_index+:8]
                                                   : old_word[8*byte_index+:8];
    end
    return merged;
  endfunction

  // Strobe mask
  function automatic reg_word_t strobe_mask(reg_strb_t strobe);
    reg_word_t mask;
    for (int byte_index = 0; byte_index < STRB_W; byte_index++) begin
      mask[8*byte_index+:8] = {8{strobe[byte_index]}};
    end
    return mask;
  endfunction

endpackage
