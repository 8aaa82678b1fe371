// Demapper types and sizes
package fd_demapper_pkg;
  import fd_pkg::*;

  // Demapper widths
  localparam int PILOT_ERROR_W = DATA_W + 1;
  localparam int LANE_ENERGY_W = 2 * PILOT_ERROR_W - 2;
  localparam int ENERGY_W = 27;
  localparam int NOISE_W = 24;
  localparam int RECIP_W = 17;
  localparam int GAIN_W = 16;
  localparam int GAIN_FRAC = 20;
  localparam int MANTISSA_W = 8;
  localparam int POSITION_W = $clog2(NOISE_W);
  localparam int VALUE_W = 21;
  localparam int LEVEL_W = 27;
  localparam int PILOTS_MAX = (LANES + SPACING_MIN - 1) / SPACING_MIN;
  localparam int PILOT_COUNT_W = $clog2(PILOTS_MAX + 1);
  localparam int RANK_W = LANE_W + 1;
  localparam logic [NOISE_W-1:0] NOISE_RESET = NOISE_W'(16384);
  // Largest sign field magnitude
  localparam int MAGNITUDE_W = LLR_W - 1;
  localparam int MAGNITUDE_MAX = 2 ** MAGNITUDE_W - 1;

  // Pipeline depths
  localparam int NOISE_LAT = 11;
  localparam int GAIN_LAT = 4;
  localparam int RANK_LAT = 4;
  localparam int LANE_LAT = 3;
  localparam int PACK_LAT = 4;

  // Level products per u
  localparam int LEVEL_PRODUCTS = 5;
  localparam int LEVEL_2 = 0;
  localparam int LEVEL_4 = 1;
  localparam int LEVEL_6 = 2;
  localparam int LEVEL_10 = 3;
  localparam int LEVEL_12 = 4;

  typedef logic [LEVEL_PRODUCTS-1:0][LEVEL_W-1:0] level_set_t;

  // Blind symbol quadrant and magnitude
  typedef struct packed {
    logic [1:0] quadrant;
    logic [MAGNITUDE_W-1:0] magnitude;
  } differential_t;

  // One packed payload symbol
  typedef struct packed {
    llr_symbol_t x;
    llr_symbol_t y;
    logic damaged;
    logic start;
    logic blind;
    logic [1:0] format;
    differential_t differential_x;
    differential_t differential_y;
  } payload_t;

  // Per-block configuration copy
  typedef struct packed {
    logic [1:0] format;
    logic [3:0] llr_shift;
    logic blind;
  } copy_fields_t;

  // Frame configuration copies, frame mask latency and lanes per valid copy
  localparam int DM_COPIES = 2;
  localparam int DM_MASK_LAT = 5;
  localparam int DM_GROUP_LANES = 2;
  localparam int DM_GROUPS = LANES / DM_GROUP_LANES;

  // Demapper stages, counted from the input registers
  localparam int DM_ALIGN_STAGE = 1 + DM_MASK_LAT;
  localparam int DM_CONTROL_STAGE = DM_ALIGN_STAGE + NOISE_LAT;
  localparam int DM_SYMBOL_STAGE = DM_CONTROL_STAGE + GAIN_LAT;
  localparam int DM_LLR_STAGE = DM_SYMBOL_STAGE + LANE_LAT;
  localparam int DM_SIDE_STAGES = DM_LLR_STAGE - DM_SYMBOL_STAGE;
  localparam int DM_CONTROL_DEPTH = DM_CONTROL_STAGE - DM_ALIGN_STAGE + 2;
  localparam int DM_LINE_DEPTH = DM_SYMBOL_STAGE - DM_ALIGN_STAGE + 2;
  // Index of the last LLR lane stage in the valid pipeline after alignment
  localparam int DM_SIDE_LAST = DM_LLR_STAGE - DM_ALIGN_STAGE - 2;

  // Block fields that travel beside the frame masks
  typedef struct packed {
    logic lock;
    logic drop;
    logic flush;
    logic commit_done;
    copy_fields_t [DM_COPIES-1:0] copy;
    logic [3:0] noise_shift;
  } align_shared_t;


  // Block fields that travel beside the LLR lanes
  typedef struct packed {
    logic drop;
    logic flush;
    logic unlocked;
    logic commit_done;
    logic [RANK_W-1:0] count;
  } side_shared_t;

  // Lane fields that travel beside the LLR lanes
  typedef struct packed {
    logic damaged;
    logic start;
    logic payload;
    logic blind;
    logic [1:0] format;
    logic [1:0] quadrant_x;
    logic [1:0] quadrant_y;
    logic [RANK_W-1:0] skip;
  } side_lane_t;

  // value / divisor, half up
  function automatic logic [RECIP_W-1:0] recip_rounded(int divisor);
    if (divisor == 0) return '0;
    return RECIP_W'((131072 + divisor) / (2 * divisor));
  endfunction

  // Format grid unit, code 3 as QPSK
  function automatic int grid_unit(logic [1:0] format);
    if (format == FMT_16QAM) return UNIT_16QAM;
    if (format == FMT_64QAM) return UNIT_64QAM;
    return UNIT_QPSK;
  endfunction

  // im sign field
  function automatic int sign_im_field(logic [1:0] format);
    if (format == FMT_16QAM) return 2;
    if (format == FMT_64QAM) return 3;
    return 1;
  endfunction

  // Quadrant from signs and turns
  function automatic logic [1:0] quadrant_of(logic negative_re, logic negative_im);
    return {negative_im, negative_re ^ negative_im};
  endfunction

endpackage
