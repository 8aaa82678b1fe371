// Output lane of carrier recovery. Each polarization is derotated by its pilot
// phase plus its unwrapped offset and decided, and its decision error is turned
// back into the equalizer's frame. A known lane is decided against its known
// symbol turned back by the lane's quarter count, so an uncorrected slip gives
// the same error as the corrected symbol. An unlocked lane passes unchanged.
module fd_carrier_output_lane
  import fd_pkg::*;
  import fd_carrier_pkg::*;
(
    input  logic                      clk,
    input  logic        [OUTPUT_LAT-1:0] stage_valid,
    input  logic                      in_lock,
    input  cplx_t                     in_symbol_x,
    input  cplx_t                     in_symbol_y,
    input  logic        [PHASE_W-1:0] in_phase_x,
    input  logic        [PHASE_W-1:0] in_phase_y,
    input  logic        [PHASE_W-1:0] in_offset_x,
    input  logic        [PHASE_W-1:0] in_offset_y,
    input  logic        [        1:0] in_count_x,
    input  logic        [        1:0] in_count_y,
    // Pilot phase plus NCO phase
    input  logic        [PHASE_W-1:0] in_return_x,
    input  logic        [PHASE_W-1:0] in_return_y,
    input  logic        [        1:0] in_format,
    input  logic                      in_known,
    input  known_bits_t               in_known_x,
    input  known_bits_t               in_known_y,
    output cplx_t                     out_symbol_x,
    output cplx_t                     out_symbol_y,
    output cplx_t                     out_error_x,
    output cplx_t                     out_error_y
);

  // Local widths
  localparam int ERROR_W = DATA_W + 1;
  localparam int ERROR_PRODUCT_W = ERROR_W + TRIG_W;
  localparam int ROUND_W = ERROR_PRODUCT_W + 1;

  // Stage types
  typedef struct packed {
    logic signed [TRIG_W-1:0] cosine;
    logic signed [TRIG_W-1:0] sine;
  } trig_t;

  typedef struct packed {
    logic signed [ERROR_W-1:0] re;
    logic signed [ERROR_W-1:0] im;
  } error_t;

  typedef struct packed {
    logic signed [ERROR_PRODUCT_W-1:0] re_cos;
    logic signed [ERROR_PRODUCT_W-1:0] im_sin;
    logic signed [ERROR_PRODUCT_W-1:0] im_cos;
    logic signed [ERROR_PRODUCT_W-1:0] re_sin;
  } product_t;

  typedef struct packed {
    cplx_t symbol;
    logic [PHASE_W-1:0] phase;
    logic [PHASE_W-1:0] turn_back;
    logic [1:0] count;
    known_bits_t known;
  } polarization_t;

  // Round and saturate
  function automatic logic signed [DATA_W-1:0] round_saturate(logic signed [ROUND_W-1:0] value);
    return DATA_W'(fd_math_pkg::round_saturate(value, ROUND_W, DATA_W, TRIG_FRAC));
  endfunction

  // Known symbol, j^(-c) (a + jb)
  function automatic error_t known_decision(known_bits_t bits, logic [1:0] count);
    logic signed [ERROR_W-1:0] a;
    logic signed [ERROR_W-1:0] b;
    a = bits.re ? -ERROR_W'(UNIT_QPSK) : ERROR_W'(UNIT_QPSK);
    b = bits.im ? -ERROR_W'(UNIT_QPSK) : ERROR_W'(UNIT_QPSK);
    case (count)
      2'd1: known_decision = '{re: b, im: -a};
      2'd2: known_decision = '{re: -a, im: -b};
      2'd3: known_decision = '{re: -b, im: a};
      default: known_decision = '{re: a, im: b};
    endcase
  endfunction

  // Lookup products
  function automatic product_t products(error_t value, trig_t trig);
    products.re_cos = ERROR_PRODUCT_W'(value.re) * ERROR_PRODUCT_W'(trig.cosine);
    products.im_sin = ERROR_PRODUCT_W'(value.im) * ERROR_PRODUCT_W'(trig.sine);
    products.im_cos = ERROR_PRODUCT_W'(value.im) * ERROR_PRODUCT_W'(trig.cosine);
    products.re_sin = ERROR_PRODUCT_W'(value.re) * ERROR_PRODUCT_W'(trig.sine);
  endfunction

  // Stage 1 phases
  polarization_t pol_x_q1;
  polarization_t pol_y_q1;
  logic lock_q1;
  logic [1:0] format_q1;
  logic known_q1;

  // Phase register
  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      pol_x_q1 <= '{
          symbol: in_symbol_x,
          phase: in_phase_x + in_offset_x,
          turn_back: in_return_x + in_offset_x,
          count: in_count_x,
          known: in_known_x
      };
      pol_y_q1 <= '{
          symbol: in_symbol_y,
          phase: in_phase_y + in_offset_y,
          turn_back: in_return_y + in_offset_y,
          count: in_count_y,
          known: in_known_y
      };
      lock_q1 <= in_lock;
      format_q1 <= in_format;
      known_q1 <= in_known;
    end
  end

  // Stage 2 turn-back lookups
  trig_t return_x;
  trig_t return_y;
  trig_t return_x_q2;
  trig_t return_y_q2;
  polarization_t pol_x_q2;
  polarization_t pol_y_q2;
  logic lock_q2;
  logic [1:0] format_q2;
  logic known_q2;

  fd_trig u_trig_return_x (
      .phase (pol_x_q1.turn_back),
      .cosine(return_x.cosine),
      .sine  (return_x.sine)
  );

  fd_trig u_trig_return_y (
      .phase (pol_y_q1.turn_back),
      .cosine(return_y.cosine),
      .sine  (return_y.sine)
  );

  // Lookup register
  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      return_x_q2 <= return_x;
      return_y_q2 <= return_y;
      pol_x_q2 <= pol_x_q1;
      pol_y_q2 <= pol_y_q1;
      lock_q2 <= lock_q1;
      format_q2 <= format_q1;
      known_q2 <= known_q1;
    end
  end

  // Stages 2 and 3 derotation
  cplx_t derotated_x;
  cplx_t derotated_y;

  fd_carrier_derotate u_derotate_x (
      .clk        (clk),
      .stage_valid(stage_valid[2:1]),
      .in_phase   (pol_x_q1.phase),
      .in_symbol  (pol_x_q2.symbol),
      .out_symbol (derotated_x)
  );

  fd_carrier_derotate u_derotate_y (
      .clk        (clk),
      .stage_valid(stage_valid[2:1]),
      .in_phase   (pol_y_q1.phase),
      .in_symbol  (pol_y_q2.symbol),
      .out_symbol (derotated_y)
  );

  trig_t return_x_q3;
  trig_t return_y_q3;
  /* verilator lint_off UNUSEDSIGNAL */
  // Phases no longer needed
  polarization_t pol_x_q3;
  polarization_t pol_y_q3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic lock_q3;
  logic [1:0] format_q3;
  logic known_q3;

  // Stage 3 register
  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      return_x_q3 <= return_x_q2;
      return_y_q3 <= return_y_q2;
      pol_x_q3 <= pol_x_q2;
      pol_y_q3 <= pol_y_q2;
      lock_q3 <= lock_q2;
      format_q3 <= format_q2;
      known_q3 <= known_q2;
    end
  end

  // Stage 4 derotated symbols
  cplx_t symbol_x_q4;
  cplx_t symbol_y_q4;
  trig_t return_x_q4;
  trig_t return_y_q4;
  logic [1:0] count_x_q4;
  logic [1:0] count_y_q4;
  known_bits_t known_x_q4;
  known_bits_t known_y_q4;
  logic [1:0] format_q4;
  logic known_q4;

  // Derotated symbol register
  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      symbol_x_q4 <= lock_q3 ? derotated_x : pol_x_q3.symbol;
      symbol_y_q4 <= lock_q3 ? derotated_y : pol_y_q3.symbol;
      return_x_q4 <= return_x_q3;
      return_y_q4 <= return_y_q3;
      count_x_q4 <= pol_x_q3.count;
      count_y_q4 <= pol_y_q3.count;
      known_x_q4 <= pol_x_q3.known;
      known_y_q4 <= pol_y_q3.known;
      format_q4 <= format_q3;
      known_q4 <= known_q3;
    end
  end

  // Stage 5: decisions and errors
  function automatic error_t decision_error(cplx_t symbol, logic [1:0] format, logic known,
                                            known_bits_t bits, logic [1:0] count);
    error_t decision;
    if (known) begin
      decision = known_decision(bits, count);
    end else begin
      decision.re = decision_value(symbol.re, format);
      decision.im = decision_value(symbol.im, format);
    end
    decision_error.re = decision.re - ERROR_W'(symbol.re);
    decision_error.im = decision.im - ERROR_W'(symbol.im);
  endfunction

  error_t error_x_q5;
  error_t error_y_q5;
  trig_t return_x_q5;
  trig_t return_y_q5;
  cplx_t symbol_x_q5;
  cplx_t symbol_y_q5;

  // Error register
  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      error_x_q5 <= decision_error(symbol_x_q4, format_q4, known_q4, known_x_q4, count_x_q4);
      error_y_q5 <= decision_error(symbol_y_q4, format_q4, known_q4, known_y_q4, count_y_q4);
      return_x_q5 <= return_x_q4;
      return_y_q5 <= return_y_q4;
      symbol_x_q5 <= symbol_x_q4;
      symbol_y_q5 <= symbol_y_q4;
    end
  end

  // Stage 6: return products
  product_t error_product_x_q6;
  product_t error_product_y_q6;
  cplx_t symbol_x_q6;
  cplx_t symbol_y_q6;

  // Error products
  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      error_product_x_q6 <= products(error_x_q5, return_x_q5);
      error_product_y_q6 <= products(error_y_q5, return_y_q5);
      symbol_x_q6 <= symbol_x_q5;
      symbol_y_q6 <= symbol_y_q5;
    end
  end

  // Stage 7 equalizer frame errors
  function automatic cplx_t returned(product_t product);
    returned.re = round_saturate(ROUND_W'(product.re_cos) - ROUND_W'(product.im_sin));
    returned.im = round_saturate(ROUND_W'(product.re_sin) + ROUND_W'(product.im_cos));
  endfunction

  // Output register
  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      out_error_x  <= returned(error_product_x_q6);
      out_error_y  <= returned(error_product_y_q6);
      out_symbol_x <= symbol_x_q6;
      out_symbol_y <= symbol_y_q6;
    end
  end

endmodule
