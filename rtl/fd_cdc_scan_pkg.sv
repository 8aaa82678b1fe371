// Dispersion scan types and sizes
/* verilator lint_off UNUSEDPARAM */
package fd_cdc_scan_pkg;
  import fd_pkg::*;

  // Band-edge window and split
  localparam int SCAN_BINS = LANES / 2;
  localparam int SCAN_FIRST_BIN = 3 * LANES / 4;
  localparam int SCAN_BEATS = 4;
  localparam int SCAN_PATHS = SCAN_BINS / SCAN_BEATS;
  localparam int SCAN_BIN_W = $clog2(SCAN_BINS);

  // Candidate ranges
  localparam int SCAN_COARSE_MAX = 64;
  localparam int SCAN_FINE_HALF = 4;
  localparam int SCAN_FINE_COUNT = 2 * SCAN_FINE_HALF + 1;
  localparam int SCAN_STEP_W = 24;
  localparam int SCAN_BETA_W = 32;
  localparam int SCAN_WIDE_W = SCAN_BETA_W + 2;

  // Result wait in blocks
  localparam int SCAN_WAIT = 384;
  localparam int SCAN_COUNT_W = 17;

  // Scan widths
  localparam int SCAN_PRODUCT_W = 32;
  localparam int SCAN_ACC_W = 48;
  localparam int SCAN_VALUE_W = 16;
  localparam int SCAN_SHIFT_W = 6;
  localparam int SCAN_TERM_W = 30;
  localparam int SCAN_SUM_W = 36;
  localparam int SCAN_REDUCED_W = 17;
  localparam int SCAN_REDUCE_SHIFT = TRIG_FRAC + SCAN_BIN_W;
  localparam int SCAN_DET_W = 36;
  localparam int SCAN_SCORE_W = 70;

  // Accumulator types
  typedef struct packed {
    logic signed [SCAN_ACC_W-1:0] re;
    logic signed [SCAN_ACC_W-1:0] im;
  } scan_acc_t;

  typedef struct packed {
    scan_acc_t xx;
    scan_acc_t xy;
    scan_acc_t yx;
    scan_acc_t yy;
  } scan_acc_set_t;

  // Tone matrix
  typedef struct packed {
    tone_t xx;
    tone_t xy;
    tone_t yx;
    tone_t yy;
  } scan_product_set_t;

  // Term types
  typedef struct packed {
    logic signed [SCAN_TERM_W-1:0] re;
    logic signed [SCAN_TERM_W-1:0] im;
  } scan_term_t;

  typedef struct packed {
    scan_term_t xx;
    scan_term_t xy;
    scan_term_t yx;
    scan_term_t yy;
  } scan_term_set_t;

  // Sum types
  typedef struct packed {
    logic signed [SCAN_SUM_W-1:0] re;
    logic signed [SCAN_SUM_W-1:0] im;
  } scan_sum_t;

  typedef struct packed {
    scan_sum_t xx;
    scan_sum_t xy;
    scan_sum_t yx;
    scan_sum_t yy;
  } scan_sum_set_t;

  // Candidate with its beats
  typedef struct packed {
    logic signed [SCAN_BETA_W-1:0] beta;
    logic last;
  } scan_candidate_t;

  // Block marks to accumulation
  typedef struct packed {
    logic first;
    logic accumulate;
    logic last;
  } scan_flags_t;

  // Settings from scan block 0
  typedef struct packed {
    logic signed [SCAN_BETA_W-1:0] low;
    logic signed [SCAN_BETA_W-1:0] high;
    logic [SCAN_STEP_W-1:0] coarse;
    logic [SCAN_STEP_W-1:0] fine;
  } scan_range_t;

endpackage
