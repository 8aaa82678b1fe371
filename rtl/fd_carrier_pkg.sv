// Carrier recovery types and sizes
// Some constants serve only one build size or a stage still being built, so unused ones are not flagged.
/* verilator lint_off UNUSEDPARAM */
package fd_carrier_pkg;
  import fd_pkg::*;

  // Datapath widths
  localparam int PRODUCT_W = 14;
  localparam int REF_W = 18;
  localparam int AVG_W = 20;
  localparam int GAP_W = 8;
  localparam int RECIP_W = 17;
  localparam int WEIGHT_W = 17;
  localparam int HISTORY_LANES = 15;
  localparam int REF_HISTORY = 2 * AVG_M_MAX;

  // Reference path latencies
  localparam int MASK_LAT = 5;
  localparam int COMPACT_LAT = 3;
  localparam int REFS_LAT = 3 + COMPACT_LAT + 3 + CORDIC_LAT + 1;
  localparam int SIDE_DEPTH = CORDIC_LAT + 2;
  localparam int SIDE_ADDR_W = $clog2(SIDE_DEPTH);

  // Frequency error scale and sums
  localparam int FREQ_SHIFT = 8;
  localparam int FREQ_W = 24;
  localparam int FREQ_SUM_W = PHASE_W + LANE_W + 2;
  localparam int ADVANCE_W = PHASE_W - 2;
  localparam int ADVANCE_SUM_W = ADVANCE_W + LANE_W;

  // Window prefix stages
  localparam int WINDOW_N_W = 4;
  localparam int WINDOW_PREFIX_STAGES = ($clog2(128 + 2 * WINDOW_N_MAX) + 1) / 2;
  localparam int WINDOW_LAT = 2 * WINDOW_PREFIX_STAGES + 3;

  // Phase search
  localparam int TEST_ANGLES = 16;
  localparam int REDUCED_W = 9;
  localparam int TEST_W = 10;
  localparam int LEVEL_W = 3;
  localparam int METRIC_W = 13;
  localparam int METRIC_SUM_W = 21;
  localparam int SEARCH_LAT = 5;
  localparam int SELECT_LAT = 2;
  localparam int TEST_ANGLE_W = $clog2(TEST_ANGLES);

  // Search grid units, UNIT_* / 8
  localparam int REDUCED_UNIT_QPSK = 64;
  localparam int REDUCED_UNIT_16QAM = 29;
  localparam int REDUCED_UNIT_64QAM = 14;

  // ML stages
  localparam int ML_PRODUCT_W = 16;
  localparam int ML_SUM_W = 24;
  localparam int ML_PRODUCT_LAT = 2;
  localparam int ML_DECIDE_LAT = 4;
  // Search count latency
  localparam int SEARCH_COUNT_LAT = 1 + $clog2(128) / 2;

  // Unwrapping scan stages
  localparam int POSITION_W = 16;
  // Header anchor product
  localparam int ANCHOR_PRODUCT_W = 14;
  localparam int UNWRAP_SCAN_STAGES = ($clog2(128) + 1) / 2;
  localparam int UNWRAP_LAT = 2 * UNWRAP_SCAN_STAGES + 3;

  // Realignment of finished blocks, and the first front lane of the next block
  localparam int CPR_REALIGN = CPR_HALO_BLOCKS * LANES - HALO_MAX;
  localparam int ADVANCE_SPLIT = LANES - CPR_REALIGN;

  // Output lanes and slip correction
  localparam int OUTPUT_LAT = 7;
  localparam int SLIP_RECORDS = (CPR_BACK_BLOCKS + 1) * CPR_REFS_MAX;
  localparam int SLIP_AGE_W = $clog2(CPR_BACK_BLOCKS + 2);
  localparam int BACK_LAT = COMPACT_LAT + 4;

  // Front latency
  localparam int FRONT_LAT = SEARCH_LAT + WINDOW_LAT + SELECT_LAT + SEARCH_COUNT_LAT
      + WINDOW_LAT + CORDIC_LAT + ML_DECIDE_LAT + ML_PRODUCT_LAT + WINDOW_LAT + CORDIC_LAT
      + UNWRAP_LAT;

  // Reference slots and queue
  localparam int REFS = CPR_REFS_MAX;
  localparam int REF_COUNT_W = $clog2(REFS + 2);
  localparam int QUEUE_DEPTH = ((CPR_LOOKAHEAD_BLOCKS + 3) * LANES + 15) / 16 + 4;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // Products and averages
  typedef struct packed {
    logic signed [PRODUCT_W-1:0] re;
    logic signed [PRODUCT_W-1:0] im;
  } product_t;

  typedef struct packed {
    logic signed [REF_W-1:0] re;
    logic signed [REF_W-1:0] im;
  } ref_value_t;

  typedef struct packed {
    logic signed [AVG_W-1:0] re;
    logic signed [AVG_W-1:0] im;
  } average_t;

  // One reference of the stream
  typedef struct packed {
    ref_value_t x;
    ref_value_t y;
    logic [INDEX_W-1:0] position;
    logic [1:0] avg_m;
  } ref_slot_t;

  // Phase queue entry
  typedef struct packed {
    logic last;
    logic [PHASE_W-1:0] phase_x;
    logic [PHASE_W-1:0] phase_y;
    logic [INDEX_W-1:0] position;
    logic [1:0] avg_m;
  } phase_entry_t;

  // Segment seen by lane
  typedef struct packed {
    logic [PHASE_W-1:0] base_x;
    logic [PHASE_W-1:0] base_y;
    logic signed [PHASE_W-1:0] delta_x;
    logic signed [PHASE_W-1:0] delta_y;
    logic [INDEX_W-1:0] position;
    logic [GAP_W-1:0] gap;
    logic [RECIP_W-1:0] recip;
  } segment_t;

  // Search metrics
  typedef logic [METRIC_W-1:0] metric_t;
  typedef logic [METRIC_SUM_W-1:0] metric_sum_t;

  // Search symbol
  typedef struct packed {
    logic signed [TEST_W-1:0] re;
    logic signed [TEST_W-1:0] im;
  } test_symbol_t;

  // Level indices k
  typedef struct packed {
    logic signed [LEVEL_W-1:0] re;
    logic signed [LEVEL_W-1:0] im;
  } level_pair_t;

  // ML products and sums
  typedef struct packed {
    logic signed [ML_PRODUCT_W-1:0] re;
    logic signed [ML_PRODUCT_W-1:0] im;
  } ml_product_t;

  typedef struct packed {
    logic signed [ML_SUM_W-1:0] re;
    logic signed [ML_SUM_W-1:0] im;
  } ml_sum_t;

  // Lane window and stage settings
  typedef struct packed {
    logic [WINDOW_N_W-1:0] window_n;
    logic triangular;
    logic bps_16;
    logic [1:0] stages;
  } lane_shape_t;

  // Known symbol bits
  typedef struct packed {
    logic re;
    logic im;
  } known_bits_t;

  // Lane into phase search
  typedef struct packed {
    cplx_t symbol_x;
    cplx_t symbol_y;
    logic [1:0] grid;
    logic lock;
    lane_shape_t shape;
    logic ref_lane;
    logic start;
    logic anchor;
    known_bits_t known_x;
    known_bits_t known_y;
    logic blind;
    logic restart;
    logic unchecked;
    logic half;
    logic [1:0] quarter_x;
    logic [1:0] quarter_y;
    logic turned_x;
    logic turned_y;
  } lane_info_t;

  // Lane information shifter slices. Each slice has its own valid copy, so one
  // valid flop enables at most (LANES + WINDOW_N_MAX) * 19 register bits.
  localparam int INFO_W = $bits(lane_info_t);
  localparam int INFO_SLICE_W = 19;
  localparam int INFO_SLICES = (INFO_W + INFO_SLICE_W - 1) / INFO_SLICE_W;

  // Lane after unwrapping
  typedef struct packed {
    logic [PHASE_W-1:0] offset;
    logic [1:0] count;
    logic correction;
    logic slip;
    logic [1:0] turns;
    logic [POSITION_W-1:0] crossing;
  } unwrap_lane_t;

  // Correction at reference lane, and whether it is a slip
  typedef struct packed {
    logic correction;
    logic slip;
    logic [1:0] turns;
    logic [POSITION_W-1:0] crossing;
  } slip_lane_t;

  // Slip record of the correction line
  typedef struct packed {
    logic [POSITION_W-1:0] ref_position;
    logic [POSITION_W-1:0] crossing;
    logic [1:0] turns;
  } back_record_t;

  typedef struct packed {
    logic valid;
    logic [SLIP_AGE_W-1:0] age;
    back_record_t record;
  } back_slot_t;

  // Lane awaiting slip correction
  typedef struct packed {
    cplx_t symbol_x;
    cplx_t symbol_y;
    cplx_t error_x;
    cplx_t error_y;
    slip_lane_t slip_x;
    slip_lane_t slip_y;
  } back_lane_t;

  // Delay line words
  typedef struct packed {
    block_tag_t tag;
    nco_tag_t nco;
    frame_tag_t frame;
    logic [LANES-1:0] ref_mask;
    logic [LANES-1:0] blind;
  } control_word_t;

  // Back end word
  typedef struct packed {
    frame_tag_t frame;
    symbol_block_t block;
    logic [LANES-1:0][1:0] format;
    logic [LANES-1:0] known;
    known_bits_t [LANES-1:0] known_x;
    known_bits_t [LANES-1:0] known_y;
    lane_shape_t [LANES-1:0] shape;
    logic [LANES-1:0] ref_mask;
    logic [LANES-1:0] blind;
    logic [LANES-1:0] anchor;
    logic [LANES-1:0] restart;
    logic [LANES-1:0] unchecked;
    logic start;
  } symbol_word_t;

  // Symbol word fields on the way to the front
  typedef struct packed {
    logic lock;
    logic start;
    logic [LANES-1:0][1:0] format;
    logic [LANES-1:0] known;
    known_bits_t [LANES-1:0] known_x;
    known_bits_t [LANES-1:0] known_y;
    lane_shape_t [LANES-1:0] shape;
    logic [LANES-1:0] ref_mask;
    logic [LANES-1:0] blind;
    logic [LANES-1:0] anchor;
    logic [LANES-1:0] restart;
    logic [LANES-1:0] unchecked;
    symbol_block_t block;
  } front_side_t;

  // Final derotation lane
  typedef struct packed {
    cplx_t symbol_x;
    cplx_t symbol_y;
    logic [PHASE_W-1:0] phase_x;
    logic [PHASE_W-1:0] phase_y;
    logic [PHASE_W-1:0] return_x;
    logic [PHASE_W-1:0] return_y;
    logic [1:0] format;
    logic known;
    known_bits_t known_x;
    known_bits_t known_y;
    logic lock;
  } final_lane_t;

  // 65536 / g, 0 for g = 0
  function automatic logic [RECIP_W-1:0] spacing_recip(int gap);
    if (gap == 0) return '0;
    return RECIP_W'((131072 + gap) / (2 * gap));
  endfunction

  // Grid level of one component, ties up
  function automatic logic signed [LEVEL_W-1:0] decision_level(logic signed [DATA_W-1:0] value,
                                                               logic [1:0] format);
    int unit;
    int half_levels;
    logic signed [LEVEL_W-1:0] level;
    case (format)
      FMT_16QAM: begin
        unit = UNIT_16QAM;
        half_levels = 2;
      end
      FMT_64QAM: begin
        unit = UNIT_64QAM;
        half_levels = 4;
      end
      default: begin
        unit = UNIT_QPSK;
        half_levels = 1;
      end
    endcase
    level = LEVEL_W'(-half_levels);
    for (int step = -3; step <= 3; step++) begin
      if ((step > -half_levels) && (step < half_levels) && (int'(value) >= step * 2 * unit)) begin
        level = LEVEL_W'(step);
      end
    end
    return level;
  endfunction

  // Nearest grid point of one component
  function automatic logic signed [DATA_W:0] decision_value(logic signed [DATA_W-1:0] value,
                                                            logic [1:0] format);
    int unit;
    case (format)
      FMT_16QAM: unit = UNIT_16QAM;
      FMT_64QAM: unit = UNIT_64QAM;
      default:   unit = UNIT_QPSK;
    endcase
    return (DATA_W + 1)'((2 * int'(decision_level(value, format)) + 1) * unit);
  endfunction

  // Quarter count scan item, restarted at an anchor
  typedef struct packed {
    logic anchor;
    logic [1:0] sum;
  } count_item_t;

  typedef count_item_t [LANES-1:0] count_scan_t;

  // Count scan operator
  function automatic count_item_t count_combine(count_item_t left, count_item_t right);
    count_combine.anchor = left.anchor || right.anchor;
    count_combine.sum = right.anchor ? right.sum : left.sum + right.sum;
  endfunction

  // Count scan levels first_level to last_level. Levels past the build size
  // are plain delays.
  function automatic count_scan_t count_levels(count_scan_t value, int first_level, int last_level);
    count_scan_t result;
    result = value;
    for (int level = first_level; level <= last_level; level++) begin
      if (level < LANE_W) begin
        count_scan_t previous;
        previous = result;
        for (int lane = (1 << level); lane < LANES; lane++) begin
          result[lane] = count_combine(previous[lane-(1<<level)], previous[lane]);
        end
      end
    end
    return result;
  endfunction

  // Scanned count with the previous block's carry
  function automatic logic [1:0] count_with_carry(count_item_t item, logic [1:0] carry);
    return item.anchor ? item.sum : carry + item.sum;
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
