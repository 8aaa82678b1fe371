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

  // Fields carried along the stages
  typedef struct packed {
    polarization_t x;
    polarization_t y;
    logic lock;
    logic [1:0] format;
    logic known;
  } carry_t;

  typedef struct packed {
    trig_t x;
    trig_t y;
  } trig_pair_t;

  typedef struct packed {
    cplx_t x;
    cplx_t y;
  } symbol_pair_t;

  // Stage pipelines. Each array starts at the stage that fills it.
  /* verilator lint_off UNUSEDSIGNAL */
  // Later stages read only some fields
  carry_t carry_q[1:4];
  /* verilator lint_on UNUSEDSIGNAL */
  trig_pair_t return_q[2:5];
  symbol_pair_t symbol_q[4:6];

  // Phase register
  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      carry_q[1] <= '{
          x: '{
              symbol: in_symbol_x,
              phase: in_phase_x + in_offset_x,
              turn_back: in_return_x + in_offset_x,
              count: in_count_x,
              known: in_known_x
          },
          y: '{
              symbol: in_symbol_y,
              phase: in_phase_y + in_offset_y,
              turn_back: in_return_y + in_offset_y,
              count: in_count_y,
              known: in_known_y
          },
          lock: in_lock,
          format: in_format,
          known: in_known
      };
    end
  end

  // Stage 2 turn-back lookups
  trig_t return_x;
  trig_t return_y;

  fd_trig u_trig_return_x (
      .phase (carry_q[1].x.turn_back),
      .cosine(return_x.cosine),
      .sine  (return_x.sine)
  );

  fd_trig u_trig_return_y (
      .phase (carry_q[1].y.turn_back),
      .cosine(return_y.cosine),
      .sine  (return_y.sine)
  );

  // Lookup register
  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      return_q[2] <= '{x: return_x, y: return_y};
    end
  end

  // Stages 2 and 3 derotation
  cplx_t derotated_x;
  cplx_t derotated_y;

  fd_carrier_derotate u_derotate_x (
      .clk        (clk),
      .stage_valid(stage_valid[2:1]),
      .in_phase   (carry_q[1].x.phase),
      .in_symbol  (carry_q[2].x.symbol),
      .out_symbol (derotated_x)
  );

  fd_carrier_derotate u_derotate_y (
      .clk        (clk),
      .stage_valid(stage_valid[2:1]),
      .in_phase   (carry_q[1].y.phase),
      .in_symbol  (carry_q[2].y.symbol),
      .out_symbol (derotated_y)
  );

  // Stage 4 derotated symbols
  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      symbol_q[4] <= '{
          x: carry_q[3].lock ? derotated_x : carry_q[3].x.symbol,
          y: carry_q[3].lock ? derotated_y : carry_q[3].y.symbol
      };
    end
  end

  // Delay chains
  always_ff @(posedge clk) begin
    for (int stage = 2; stage <= 4; stage++) begin
      if (stage_valid[stage-1]) begin
        carry_q[stage] <= carry_q[stage-1];
      end
    end
    for (int stage = 3; stage <= 5; stage++) begin
      if (stage_valid[stage-1]) begin
        return_q[stage] <= return_q[stage-1];
      end
    end
    for (int stage = 5; stage <= 6; stage++) begin
      if (stage_valid[stage-1]) begin
        symbol_q[stage] <= symbol_q[stage-1];
      end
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

  // Error register
  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      error_x_q5 <= decision_error(symbol_q[4].x, carry_q[4].format, carry_q[4].known,
                                   carry_q[4].x.known, carry_q[4].x.count);
      error_y_q5 <= decision_error(symbol_q[4].y, carry_q[4].format, carry_q[4].known,
                                   carry_q[4].y.known, carry_q[4].y.count);
    end
  end

  // Stage 6: return products
  product_t error_product_x_q6;
  product_t error_product_y_q6;

  // Error products
  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      error_product_x_q6 <= products(error_x_q5, return_q[5].x);
      error_product_y_q6 <= products(error_y_q5, return_q[5].y);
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
      out_symbol_x <= symbol_q[6].x;
      out_symbol_y <= symbol_q[6].y;
    end
  end

endmodule
