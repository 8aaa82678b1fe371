// Demapper types and sizes
package fd_demapper_pkg;
  import fd_pkg::*;

  // Widths
  localparam int PILOT_ERROR_W = DATA_W + 1;
  localparam int LANE_ENERGY_W = 2 * PILOT_ERROR_W - 2;
  localparam int ENERGY_W = 27;
  localparam int NOISE_W = 24;
  localparam int RECIP_W = 17;
  localparam int GAIN_W = 16;
  localparam int GAIN_FRAC = 20;
  localparam int MANTISSA_W = 8;
  localparam int PILOTS_MAX = (LANES + SPACING_MIN - 1) / SPACING_MIN;
  localparam int PILOT_COUNT_W = $clog2(PILOTS_MAX + 1);
  localparam logic [NOISE_W-1:0] NOISE_RESET = NOISE_W'(16384);

  // One packed payload symbol
  typedef struct packed {
    llr_symbol_t x;
    llr_symbol_t y;
    logic damaged;
    logic start;
  } payload_t;

  // Per-block copy of the configuration fields the demapper uses
  typedef struct packed {
    logic [1:0] format;
    logic [3:0] llr_shift;
  } copy_fields_t;

  // value / divisor rounded half up, for constant tables
  function automatic logic [RECIP_W-1:0] recip_rounded(int divisor);
    if (divisor == 0) return '0;
    return RECIP_W'((131072 + divisor) / (2 * divisor));
  endfunction

endpackage
