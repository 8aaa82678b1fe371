// Frame synchronizer types
package fd_framesync_pkg;
  import fd_pkg::*;

  // Two-bit reduced symbols
  localparam int REDUCED_W = 2;
  localparam int HEADER_BITS = 2 * HEADER_LEN;
  localparam int WINDOW_LANES = FS_WINDOW_BLOCKS * LANES;
  localparam int CORRELATED_LANES = LANES - 1 + HEADER_LEN;
  localparam int QUADRANT_W = 2;
  localparam int COUNT_W = 4;
  localparam int THRESHOLD_W = 8;

  // Largest equalizer output lag
  localparam int SAME_HEADER_LAG = 7;

  // Reduced symbol
  typedef struct packed {
    logic signed [REDUCED_W-1:0] re;
    logic signed [REDUCED_W-1:0] im;
  } reduced_t;

  // Header bits
  typedef logic [HEADER_BITS-1:0] header_t;

  // Correlation kinds
  localparam int KINDS = 4;
  localparam int KIND_X_ON_X = 0;
  localparam int KIND_Y_ON_Y = 1;
  localparam int KIND_X_ON_Y = 2;
  localparam int KIND_Y_ON_X = 3;

  // Hit set
  typedef struct packed {
    logic [KINDS-1:0] hit;
    logic [KINDS-1:0][QUADRANT_W-1:0] quadrant;
  } offset_result_t;

  // Settings type
  typedef struct packed {
    logic [THRESHOLD_W-1:0] threshold;
    logic [COUNT_W-1:0] lock_hits;
    logic [COUNT_W-1:0] unlock_misses;
  } settings_t;

  // Sideband type
  typedef struct packed {
    logic drop;
    logic commit;
  } flags_t;

  // Symbol reduction
  function automatic reduced_t reduce(input cplx_t symbol);
    reduced_t reduced;
    reduced.re = symbol.re[DATA_W-1-:REDUCED_W];
    reduced.im = symbol.im[DATA_W-1-:REDUCED_W];
    return reduced;
  endfunction

  // PRBS x^15 + x^14 + 1 over the header, bit 2j in-phase and 2j + 1 quadrature of symbol j
  function automatic header_t header_bits(input logic [PRBS_W-1:0] seed);
    logic [PRBS_W-1:0] state;
    logic feedback;
    header_t bits;
    state = seed;
    for (int index = 0; index < HEADER_BITS; index++) begin
      feedback = state[PRBS_W-1] ^ state[PRBS_W-2];
      state = {state[PRBS_W-2:0], feedback};
      bits[index] = feedback;
    end
    return bits;
  endfunction

endpackage
