// Equalizer formats and tap arrays
package fd_equalizer_pkg;

  import fd_pkg::*;

  // Filter geometry
  localparam int TAPS = 15;
  localparam int CENTER_TAP = 7;
  localparam int FILTERS = 4;
  localparam int HISTORY = TAPS - 2;
  localparam int GUARD_LAG = 7;
  localparam int GUARD_LAGS = 2 * GUARD_LAG + 1;
  localparam int MIRROR_W = 5;
  localparam int TAP_INDEX_W = $clog2(TAPS);
  localparam int WINDOW = SPB + HISTORY;

  // Filter index, output then input
  localparam int FILTER_XX = 0;
  localparam int FILTER_XY = 1;
  localparam int FILTER_YX = 2;
  localparam int FILTER_YY = 3;

  // Widths and scaling
  localparam int ACC_W = 24;
  localparam int ACC_FRAC = 22;
  localparam int COEF_W = 16;
  localparam int COEF_SHIFT = ACC_W - COEF_W;
  localparam int OUT_SHIFT = ACC_FRAC - COEF_SHIFT;
  localparam int RED_W = 8;
  localparam int RED_SHIFT = 4;
  localparam int ERR_W = 10;
  localparam int ERR_SHIFT = 19;
  localparam int DD_SHIFT = 1;
  localparam int GRAD_W = 18;
  localparam int STEP_UP = 8;
  localparam int MU_W = 5;
  localparam int POWER_SQ_W = 2 * DATA_W;
  localparam int RADIUS_W = POWER_SQ_W + 1;

  // Output power average and scaled RDE thresholds
  localparam int POWER_LAG = 16;
  localparam int POWER_DEPTH = 32;
  localparam int POWER_ADDR_W = $clog2(POWER_DEPTH);
  localparam int POWER_SHIFT = 10;
  localparam int NOMINAL_POWER_SHIFT = 19;
  localparam int THRESHOLD_W = 26;
  localparam int THRESHOLDS_16QAM = 2;
  localparam int THRESHOLDS_64QAM = 8;

  // Filter, gradient and guard tree terms
  localparam int FILTER_TERM_W = COEF_W + DATA_W + 1;
  localparam int FILTER_TERMS = 2 * TAPS;
  localparam int LANE_COLUMN_X_RE = 0;
  localparam int LANE_COLUMN_X_IM = 1;
  localparam int LANE_COLUMN_Y_RE = 2;
  localparam int LANE_COLUMN_Y_IM = 3;
  localparam int LANE_COLUMNS = 4;
  localparam int GRAD_COLUMNS = 2 * FILTERS;
  localparam int GRAD_TERM_W = ERR_W + RED_W + 1;
  localparam int GUARD_COLUMNS = 2 * GUARD_LAGS + 2;
  localparam int GUARD_POWER_X = 2 * GUARD_LAGS;
  localparam int GUARD_POWER_Y = 2 * GUARD_LAGS + 1;
  localparam int GUARD_TERM_W = 2 * RED_W + 1;

  // Memory depths are powers of two, so seq modulo depth is exact.
  localparam int SHORT_DEPTH = 1 << $clog2(DELAY_EQ_SHORT);
  localparam int LONG_DEPTH = 1 << $clog2(DELAY_EQ_LONG);
  localparam int SHORT_ADDR_W = $clog2(SHORT_DEPTH);
  localparam int LONG_ADDR_W = $clog2(LONG_DEPTH);
  localparam int WINDOW_DELAY_DEPTH = 16;
  localparam int BLOCK_AGE_W = $clog2(DELAY_EQ_LONG + 1);
  localparam int BLOCK_AGE_MAX = (1 << BLOCK_AGE_W) - 1;
  localparam int WINDOW_DELAY_ADDR_W = $clog2(WINDOW_DELAY_DEPTH);

  // Complex types
  typedef struct packed {
    logic signed [ACC_W-1:0] re;
    logic signed [ACC_W-1:0] im;
  } acc_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] re;
    logic signed [COEF_W-1:0] im;
  } coef_t;

  typedef struct packed {
    logic signed [RED_W-1:0] re;
    logic signed [RED_W-1:0] im;
  } red_t;

  typedef struct packed {
    logic signed [ERR_W-1:0] re;
    logic signed [ERR_W-1:0] im;
  } err_t;

  typedef struct packed {
    logic signed [GRAD_W-1:0] re;
    logic signed [GRAD_W-1:0] im;
  } grad_t;

  // Tap sets
  typedef acc_t [FILTERS-1:0][TAPS-1:0] acc_set_t;
  typedef coef_t [FILTERS-1:0][TAPS-1:0] coef_set_t;
  typedef grad_t [FILTERS-1:0][TAPS-1:0] grad_set_t;

  // Window types
  typedef cplx_t [WINDOW-1:0] window_t;
  typedef red_t [WINDOW-1:0] red_window_t;
  typedef err_t [LANES-1:0] err_vec_t;

  // Block windows
  typedef struct packed {
    window_t x;
    window_t y;
  } window_block_t;

  typedef struct packed {
    red_window_t x;
    red_window_t y;
  } red_block_t;

  // Error vectors
  typedef struct packed {
    err_vec_t x;
    err_vec_t y;
  } err_block_t;

  // Gradient source
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic apply;
    logic rde;
    logic dd;
  } grad_tag_t;

  // Scaled ring thresholds of one polarization
  typedef struct packed {
    logic [THRESHOLDS_16QAM-1:0][THRESHOLD_W-1:0] qam16;
    logic [THRESHOLDS_64QAM-1:0][THRESHOLD_W-1:0] qam64;
  } ring_thresholds_t;

  // sat(round(value, RED_SHIFT), RED_W)
  function automatic red_t reduce_sample(cplx_t sample);
    logic signed [DATA_W:0] rounded_re;
    logic signed [DATA_W:0] rounded_im;
    red_t reduced;
    rounded_re = ((DATA_W + 1)'(sample.re) + (DATA_W + 1)'(1 << (RED_SHIFT - 1))) >>> RED_SHIFT;
    rounded_im = ((DATA_W + 1)'(sample.im) + (DATA_W + 1)'(1 << (RED_SHIFT - 1))) >>> RED_SHIFT;
    reduced.re = (rounded_re > (DATA_W + 1)'((1 << (RED_W - 1)) - 1)) ?
        RED_W'((1 << (RED_W - 1)) - 1) : RED_W'(rounded_re);
    reduced.im = (rounded_im > (DATA_W + 1)'((1 << (RED_W - 1)) - 1)) ?
        RED_W'((1 << (RED_W - 1)) - 1) : RED_W'(rounded_im);
    return reduced;
  endfunction

endpackage
