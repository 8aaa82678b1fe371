// Fulton-DSP shared definitions
// Some constants serve only one build size or a later unit, so unused ones are not flagged.
/* verilator lint_off UNUSEDPARAM */
package fd_pkg;

  // Build size
`ifdef FD_LANES
  localparam int LANES = `FD_LANES;
`else
  localparam int LANES = 128;
`endif
  localparam int SPB = 2 * LANES;
  localparam int FFT_N = 4 * LANES;
  localparam int LANE_W = $clog2(LANES);

  // Numeric formats
  localparam int ADC_W = 8;
  localparam int DATA_W = 12;
  localparam int PHASE_W = 16;
  localparam int NCO_W = 32;
  localparam int TRIG_W = 13;
  localparam int TRIG_FRAC = 12;
  localparam int LLR_W = 6;
  localparam int LLR_FIELDS = 6;
  localparam int CORDIC_ITER = 14;
  localparam int CORDIC_LAT = 1 + CORDIC_ITER / 2;
  localparam int POWER_W = 32;

  // Grid units for RMS 512
  localparam int UNIT_QPSK = 512;
  localparam int UNIT_16QAM = 229;
  localparam int UNIT_64QAM = 112;

  // Frame format
  localparam int FRAME_LEN = 16384;
  localparam int INDEX_W = 14;
  localparam int HEADER_LEN = 64;
  localparam int SPACING_MIN = 16;
  localparam int SPACING_MAX = 128;
  localparam int SPACING_W = 8;
  localparam int PRBS_W = 15;
  localparam logic [PRBS_W-1:0] SEED_X_DEFAULT = 15'h6EDD;
  localparam logic [PRBS_W-1:0] SEED_Y_DEFAULT = 15'h521D;

  // Carrier recovery limits
  localparam int AVG_M_MAX = 2;
  localparam int WINDOW_N_MAX = 15;
  localparam int ML_STAGES_MAX = 2;
  localparam int HALO_MAX = (1 + ML_STAGES_MAX) * WINDOW_N_MAX;
  // The longest reference interval, at the end of a frame, is S + 15.
  localparam int CPR_INTERVAL_MAX = SPACING_MAX + 15;
  localparam int CPR_FRONT_BLOCKS = ((AVG_M_MAX + 1) * SPACING_MAX + 15 + LANES - 1) / LANES;
  localparam int CPR_HALO_BLOCKS = (HALO_MAX + LANES - 1) / LANES;
  localparam int CPR_BACK_BLOCKS = (CPR_INTERVAL_MAX + LANES - 1) / LANES;
  localparam int CPR_LOOKAHEAD_BLOCKS = CPR_FRONT_BLOCKS + CPR_HALO_BLOCKS + CPR_BACK_BLOCKS;
  localparam int CPR_REFS_MAX = (LANES + 15) / 16 + 1;

  // Frame synchronizer window
  localparam int FS_WINDOW_BLOCKS = (LANES + HEADER_LEN - 1 + LANES - 1) / LANES;

  // Latency budgets, valid to valid
  localparam int LAT_FE = 12;
  localparam int LAT_CDC = 96;
  localparam int LAT_TR = 24;
  localparam int LAT_EQ = 24;
  localparam int LAT_FOE = 12;
  localparam int LAT_FS = 16;
  localparam int LAT_CPR = 128;
  localparam int LAT_DM = 28;

  // Cycles through fd_adder_tree, which registers every second adder level and the last.
  function automatic int adder_tree_latency(int inputs);
    return ($clog2(inputs) + 1) / 2;
  endfunction

  // Feedback delays in blocks
  localparam int SEQ_W = 10;
  localparam int DELAY_TONE = 8;
  localparam int DELAY_CENTROID = LAT_TR + LAT_EQ + 16;
  localparam int DELAY_EQ_SHORT = 32;
  localparam int DELAY_CPR_PATH = LAT_FOE + LAT_FS + (FS_WINDOW_BLOCKS - 1) + LAT_CPR
                                 + CPR_LOOKAHEAD_BLOCKS;
  localparam int DELAY_EQ_LONG = LAT_EQ + DELAY_CPR_PATH + 16;
  localparam int DELAY_FREQ = DELAY_CPR_PATH + 8;

  // Blocks, index 0 earliest
  typedef logic signed [ADC_W-1:0] adc_t;
  typedef adc_t [SPB-1:0] adc_vec_t;
  typedef logic signed [DATA_W-1:0] comp_t;

  // Complex component
  typedef struct packed {
    comp_t re;
    comp_t im;
  } cplx_t;

  // Vectors and blocks
  typedef cplx_t [SPB-1:0] sample_vec_t;
  typedef cplx_t [LANES-1:0] symbol_vec_t;

  typedef struct packed {
    sample_vec_t x;
    sample_vec_t y;
  } sample_block_t;

  typedef struct packed {
    symbol_vec_t x;
    symbol_vec_t y;
  } symbol_block_t;

  // Block sideband
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic commit;
    logic drop;
  } block_tag_t;

  // Tap centering between timing recovery and the equalizer: the stream step
  // before a block and the two samples of each polarization that a step of -1 removed
  typedef struct packed {
    logic signed [1:0] step;
    cplx_t [1:0] x;
    cplx_t [1:0] y;
  } centre_shift_t;

  typedef struct packed {
    logic [PHASE_W-1:0] phase;
    logic [NCO_W-1:0] freq;
  } nco_tag_t;

  // Block tag
  typedef struct packed {
    logic lock;
    logic [INDEX_W-1:0] index;
    logic [LANES-1:0] epoch;
    logic cfg_epoch;
  } frame_tag_t;

  // Modulation formats
  typedef enum logic [1:0] {
    FMT_QPSK  = 2'd0,
    FMT_16QAM = 2'd1,
    FMT_64QAM = 2'd2
  } format_e;

  // Equalizer modes
  typedef enum logic [1:0] {
    EQ_CMA = 2'd0,
    EQ_RDE = 2'd1,
    EQ_DD  = 2'd2
  } eq_mode_e;

  // Unit configuration copies
  typedef struct packed {
    logic [3:0][2:0] skew_int;
    logic [3:0][5:0] skew_frac;
    logic dc_enable;
    logic gain_enable;
    logic orth_enable;
    logic [3:0] dc_shift;
    logic [3:0] gain_shift;
    logic [3:0] orth_shift;
    logic [23:0] power_target;
  } fe_cfg_t;

  // Dispersion compensator configuration
  typedef struct packed {
    logic signed [31:0] beta;
    logic [15:0] scan_blocks;
    logic scan_start;
    logic signed [31:0] scan_min;
    logic signed [31:0] scan_max;
    logic [23:0] scan_coarse;
    logic [23:0] scan_fine;
  } cdc_cfg_t;

  // Timing recovery configuration
  typedef struct packed {
    logic loop_enable;
    logic track;
    logic centroid_enable;
    logic [4:0] kp_shift_acq;
    logic [4:0] ki_shift_acq;
    logic [4:0] kp_shift_trk;
    logic [4:0] ki_shift_trk;
  } tr_cfg_t;

  // Equalizer configuration
  typedef struct packed {
    eq_mode_e mode;
    format_e format;
    logic freeze;
    logic tap_init;
    logic row_exchange;
    logic signed [3:0] y_shift;
    logic y_reload;
    logic [4:0] mu_shift_cma;
    logic [4:0] mu_shift_rde;
    logic [4:0] mu_shift_dd;
    logic guard_enable;
    logic [15:0] guard_threshold;
    logic [7:0] guard_blocks;
    logic center_enable;
  } eq_cfg_t;

  // Frequency estimator configuration
  typedef struct packed {
    logic signed [NCO_W-1:0] freq_base;
    logic track_enable;
    logic [4:0] ki_shift;
    logic search_start;
    logic [23:0] search_coarse;
    logic [23:0] search_fine;
  } foe_cfg_t;

  // Frequency search
  localparam int FOE_CAPTURE_LEN = 128;
  localparam int FOE_ROWS = LANES / 4;
  localparam int FOE_COLUMNS = 8;
  localparam int FOE_COARSE_ANGLES = 4;
  localparam int FOE_FINE_ANGLES = 32;
  localparam int FOE_COARSE_TRIALS = 179;
  localparam int FOE_FINE_TRIALS = 11;
  localparam int FOE_PASS_BEATS = FOE_CAPTURE_LEN / FOE_ROWS;
  localparam int FOE_COARSE_PASSES =
      (FOE_COARSE_TRIALS * FOE_COARSE_ANGLES + FOE_COLUMNS - 1) / FOE_COLUMNS;
  localparam int FOE_FINE_PASSES = FOE_FINE_TRIALS * FOE_FINE_ANGLES / FOE_COLUMNS;
  localparam int FOE_PASS_W = $clog2(FOE_COARSE_PASSES);
  localparam int FOE_SEARCH_BLOCKS = FOE_CAPTURE_LEN / LANES
      + (FOE_COARSE_PASSES + FOE_FINE_PASSES) * FOE_PASS_BEATS + 64;
  localparam int FOE_DIST_W = 23;
  localparam int FOE_METRIC_W = 30;
  localparam int FOE_STEP_W = 24;
  localparam int FOE_MAGNITUDE_W = 20;
  localparam int FOE_GRID_W = 12;
  localparam int FOE_GRID_LEVELS = 4;

  // Search grid of one capture: level k covers a >= threshold[k] (threshold[0]
  // is 0) and has its point at point[k]. Levels past top are never taken.
  typedef struct packed {
    logic [1:0] top;
    logic [FOE_GRID_LEVELS-1:1][FOE_GRID_W-1:0] threshold;
    logic [FOE_GRID_LEVELS-1:0][FOE_GRID_W-1:0] point;
  } foe_grid_t;

  // Frame synchronizer configuration
  typedef struct packed {
    logic [3:0] lock_hits;
    logic [3:0] unlock_misses;
    logic [7:0] threshold;
  } fs_cfg_t;

  // Configuration selected by epoch from the frame synchronizer on
  typedef struct packed {
    format_e format;
    logic [SPACING_W-1:0] spacing;
    logic [PRBS_W-1:0] seed_x;
    logic [PRBS_W-1:0] seed_y;
    logic blind;
    logic [1:0] avg_m;
    logic [3:0] window_n;
    logic [1:0] ml_stages;
    logic bps_16;
    logic triangular;
    logic [3:0] noise_shift;
    logic [3:0] llr_shift;
  } frame_cfg_t;

  // Gate for a valid or event that a flop of control's reset domain takes from the datapath.
  // The soft reset bit is a flop of control's own domain, so the gate drops the update from
  // the first edge after the bit sets, whatever the delay of the datapath reset tree.
  function automatic logic kept_update(logic soft_reset, logic update);
    return update && !soft_reset;
  endfunction

  // Unit status toward control
  typedef struct packed {
    logic valid;
    logic [POWER_W-1:0] power;
  } fe_status_t;

  // Unit status
  typedef struct packed {
    logic bank_ready;
    logic scan_started;
    logic scan_done;
    logic signed [31:0] scan_beta;
  } cdc_status_t;

  typedef struct packed {
    logic overflow;
    logic signed [31:0] clock_offset;
  } tr_status_t;

  typedef struct packed {
    logic singularity;
    logic signed [7:0] centroid;
  } eq_status_t;

  typedef struct packed {
    logic search_started;
    logic search_done;
    logic signed [NCO_W-1:0] freq;
  } foe_status_t;

  typedef struct packed {
    logic same_header;
    logic lock;
    logic locked_event;
    logic unlocked_event;
    logic header_found;
    logic swap;
    logic signed [LANE_W:0] lane_distance;
    logic [1:0] quadrant_x;
    logic [1:0] quadrant_y;
  } fs_status_t;

  typedef struct packed {
    logic slip_x;
    logic slip_y;
  } cpr_status_t;

  // Unit status that the units send while in reset
  localparam fe_status_t FE_STATUS_RESET = '0;
  localparam cdc_status_t CDC_STATUS_RESET = '{
      bank_ready: 1'b1,
      scan_started: 1'b0,
      scan_done: 1'b0,
      scan_beta: '0
  };
  localparam tr_status_t TR_STATUS_RESET = '0;
  localparam eq_status_t EQ_STATUS_RESET = '0;
  localparam foe_status_t FOE_STATUS_RESET = '0;
  localparam logic [NCO_W-1:0] FOE_INTEGRATOR_RESET = '0;
  localparam fs_status_t FS_STATUS_RESET = '0;
  localparam cpr_status_t CPR_STATUS_RESET = '0;

  // Pilot flags and known bits that come with each carrier recovery output block
  typedef struct packed {
    logic [LANES-1:0] pilot;
    logic [LANES-1:0] x_re;
    logic [LANES-1:0] x_im;
    logic [LANES-1:0] y_re;
    logic [LANES-1:0] y_im;
  } pilot_refs_t;

  typedef struct packed {
    logic commit_done;
    logic frame_out;
  } dm_status_t;

  // Feedback tagged with its block
  typedef struct packed {
    logic signed [31:0] re;
    logic signed [31:0] im;
  } tone_t;

  // Clock tone products, X(k)·X*(k + FFT_N/2)
  typedef struct packed {
    logic valid;
    logic [SEQ_W-1:0] seq;
    tone_t xx;
    tone_t xy;
    tone_t yx;
    tone_t yy;
  } tone_fb_t;

  // Feedback records
  typedef struct packed {
    logic valid;
    logic [SEQ_W-1:0] seq;
    logic signed [7:0] offset;
  } centroid_fb_t;

  typedef struct packed {
    logic valid;
    logic [SEQ_W-1:0] seq;
    symbol_block_t error;
  } error_fb_t;

  typedef struct packed {
    logic valid;
    logic [SEQ_W-1:0] seq;
    logic signed [23:0] error;
  } freq_fb_t;

  // FEC output word
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef llr_t [LLR_FIELDS-1:0] llr_symbol_t;
  typedef llr_symbol_t [LANES-1:0] llr_vec_t;

  // LLR block
  typedef struct packed {
    llr_vec_t x;
    llr_vec_t y;
  } llr_block_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
