// Carrier recovery types and sizes
package fd_carrier_pkg;
  import fd_pkg::*;

  // Widths
  localparam int PRODUCT_W = 14;
  localparam int REF_W = 18;
  localparam int AVG_W = 20;
  localparam int GAP_W = 8;
  localparam int RECIP_W = 17;
  localparam int WEIGHT_W = 17;
  localparam int HISTORY_LANES = 15;
  localparam int REF_HISTORY = 2 * AVG_M_MAX;

  // Reference slots per block and phase queue size
  localparam int REFS = CPR_REFS_MAX;
  localparam int REF_COUNT_W = $clog2(REFS + 2);
  localparam int QUEUE_DEPTH = ((CPR_LOOKAHEAD_BLOCKS + 3) * LANES + 15) / 16 + 4;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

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

  // Phase queue entry, last marks the end of a lock interval
  typedef struct packed {
    logic last;
    logic [PHASE_W-1:0] phase_x;
    logic [PHASE_W-1:0] phase_y;
    logic [INDEX_W-1:0] position;
  } phase_entry_t;

  // Interpolation segment as seen by one lane
  typedef struct packed {
    logic [PHASE_W-1:0] base_x;
    logic [PHASE_W-1:0] base_y;
    logic signed [PHASE_W-1:0] delta_x;
    logic signed [PHASE_W-1:0] delta_y;
    logic [INDEX_W-1:0] position;
    logic [GAP_W-1:0] gap;
    logic [RECIP_W-1:0] recip;
  } segment_t;

  // Known symbol bits of one lane, bit 0 is +UNIT_QPSK
  typedef struct packed {
    logic re;
    logic im;
  } known_bits_t;

  // Delay line words
  typedef struct packed {
    block_tag_t tag;
    nco_tag_t nco;
    frame_tag_t frame;
    logic [LANES-1:0] ref_mask;
  } control_word_t;

  typedef struct packed {
    block_tag_t tag;
    frame_tag_t frame;
    symbol_block_t block;
    logic [LANES-1:0][1:0] format;
    logic [LANES-1:0] known;
    known_bits_t [LANES-1:0] known_x;
    known_bits_t [LANES-1:0] known_y;
  } symbol_word_t;

  // 65536 / g rounded half up, 0 for g = 0
  function automatic logic [RECIP_W-1:0] spacing_recip(int gap);
    if (gap == 0) return '0;
    return RECIP_W'((131072 + gap) / (2 * gap));
  endfunction

endpackage
