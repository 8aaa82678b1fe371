// One lane of the carrier recovery symbol path. It interpolates the lane's
// phase inside its segment, derotates both polarizations, decides each
// symbol and turns the decision error back through the carrier and NCO
// phases into the equalizer's frame.
module fd_carrier_lane
  import fd_pkg::*;
  import fd_carrier_pkg::*;
(
    input  logic                      clk,
    // Valid of the block in each stage from the segment stage on
    input  logic        [        9:0] stage_valid,
    input  segment_t                  in_segment,
    input  logic        [INDEX_W-1:0] in_lane_index,
    input  logic        [PHASE_W-1:0] in_nco_phase,
    // Lane offset of the NCO phase, one stage after the segment
    input  logic        [PHASE_W-1:0] in_nco_offset,
    input  cplx_t                     in_symbol_x,
    input  cplx_t                     in_symbol_y,
    input  logic        [        1:0] in_format,
    input  logic                      in_known,
    input  known_bits_t               in_known_x,
    input  known_bits_t               in_known_y,
    input  logic                      in_lock,
    output cplx_t                     out_symbol_x,
    output cplx_t                     out_symbol_y,
    output cplx_t                     out_error_x,
    output cplx_t                     out_error_y
);

  localparam int DISTANCE_W = INDEX_W;
  localparam int DW_W = PHASE_W + WEIGHT_W + 1;
  localparam int ROTATE_W = DATA_W + TRIG_W;
  localparam int ERROR_W = DATA_W + 1;
  localparam int ERROR_PRODUCT_W = ERROR_W + TRIG_W;

  typedef struct packed {
    logic signed [TRIG_W-1:0] cosine;
    logic signed [TRIG_W-1:0] sine;
  } trig_t;

  typedef struct packed {
    logic signed [ROTATE_W-1:0] re_cos;
    logic signed [ROTATE_W-1:0] im_sin;
    logic signed [ROTATE_W-1:0] im_cos;
    logic signed [ROTATE_W-1:0] re_sin;
  } rotate_product_t;

  typedef struct packed {
    logic signed [ERROR_W-1:0] re;
    logic signed [ERROR_W-1:0] im;
  } error_t;

  typedef struct packed {
    logic signed [ERROR_PRODUCT_W-1:0] re_cos;
    logic signed [ERROR_PRODUCT_W-1:0] im_sin;
    logic signed [ERROR_PRODUCT_W-1:0] re_sin;
    logic signed [ERROR_PRODUCT_W-1:0] im_cos;
  } error_product_t;

  function automatic logic signed [DATA_W-1:0] round_saturate(
      logic signed [ERROR_PRODUCT_W:0] value);
    logic signed [ERROR_PRODUCT_W:0] rounded;
    rounded = (value + (ERROR_PRODUCT_W + 1)'(1 << (TRIG_FRAC - 1))) >>> TRIG_FRAC;
    if (rounded > (ERROR_PRODUCT_W + 1)'(2 ** (DATA_W - 1) - 1)) begin
      return DATA_W'(2 ** (DATA_W - 1) - 1);
    end else if (rounded < -(ERROR_PRODUCT_W + 1)'(2 ** (DATA_W - 1))) begin
      return DATA_W'(-(2 ** (DATA_W - 1)));
    end
    return DATA_W'(rounded);
  endfunction

  // Nearest level of the lane's grid, a tie goes up
  function automatic logic signed [ERROR_W-1:0] decide(logic signed [DATA_W-1:0] value,
                                                       logic [1:0] format);
    int unit;
    int half_levels;
    int level;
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
    level = -half_levels;
    for (int step = -3; step <= 3; step++) begin
      if ((step > -half_levels) && (step < half_levels) && (int'(value) >= step * 2 * unit)) begin
        level = step;
      end
    end
    return ERROR_W'((2 * level + 1) * unit);
  endfunction

  function automatic logic signed [ERROR_W-1:0] known_level(logic bit_value);
    return bit_value ? -ERROR_W'(UNIT_QPSK) : ERROR_W'(UNIT_QPSK);
  endfunction

  // Stage 4: distance into the segment
  logic [GAP_W-1:0] distance_4_q;
  logic [RECIP_W-1:0] recip_4_q;
  logic signed [PHASE_W-1:0] delta_x_4_q;
  logic signed [PHASE_W-1:0] delta_y_4_q;
  logic [PHASE_W-1:0] base_x_4_q;
  logic [PHASE_W-1:0] base_y_4_q;
  logic [PHASE_W-1:0] nco_phase_4_q;
  logic [DISTANCE_W-1:0] distance;

  assign distance = in_lane_index - in_segment.position;

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      distance_4_q <= (distance > DISTANCE_W'(in_segment.gap)) ? in_segment.gap : GAP_W'(distance);
      recip_4_q <= in_segment.recip;
      delta_x_4_q <= in_segment.delta_x;
      delta_y_4_q <= in_segment.delta_y;
      base_x_4_q <= in_segment.base_x;
      base_y_4_q <= in_segment.base_y;
      nco_phase_4_q <= in_nco_phase;
    end
  end

  // Stage 5: weight, lane NCO phase
  logic [WEIGHT_W-1:0] weight_5_q;
  logic signed [PHASE_W-1:0] delta_x_5_q;
  logic signed [PHASE_W-1:0] delta_y_5_q;
  logic [PHASE_W-1:0] base_x_5_q;
  logic [PHASE_W-1:0] base_y_5_q;
  logic [PHASE_W-1:0] nco_5_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The distance never exceeds the gap, so the weight stays within 17 bits
  logic [GAP_W+RECIP_W-1:0] weight;
  /* verilator lint_on UNUSEDSIGNAL */

  assign weight = (GAP_W + RECIP_W)'(distance_4_q) * (GAP_W + RECIP_W)'(recip_4_q);

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      weight_5_q <= weight[WEIGHT_W-1:0];
      delta_x_5_q <= delta_x_4_q;
      delta_y_5_q <= delta_y_4_q;
      base_x_5_q <= base_x_4_q;
      base_y_5_q <= base_y_4_q;
      nco_5_q <= nco_phase_4_q + in_nco_offset;
    end
  end

  // Stage 6: phase step times weight
  logic signed [DW_W-1:0] step_x_6_q;
  logic signed [DW_W-1:0] step_y_6_q;
  logic [PHASE_W-1:0] base_x_6_q;
  logic [PHASE_W-1:0] base_y_6_q;
  logic [PHASE_W-1:0] nco_6_q;

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      step_x_6_q <= DW_W'(delta_x_5_q) * $signed({1'b0, weight_5_q});
      step_y_6_q <= DW_W'(delta_y_5_q) * $signed({1'b0, weight_5_q});
      base_x_6_q <= base_x_5_q;
      base_y_6_q <= base_y_5_q;
      nco_6_q <= nco_5_q;
    end
  end

  // Stage 7: symbol phase
  logic [PHASE_W-1:0] phase_x_7_q;
  logic [PHASE_W-1:0] phase_y_7_q;
  logic [PHASE_W-1:0] nco_7_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The phase is modulo one turn
  logic signed [DW_W-1:0] rounded_x;
  logic signed [DW_W-1:0] rounded_y;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rounded_x = (step_x_6_q + DW_W'(1 << (PHASE_W - 1))) >>> PHASE_W;
  assign rounded_y = (step_y_6_q + DW_W'(1 << (PHASE_W - 1))) >>> PHASE_W;

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      phase_x_7_q <= base_x_6_q + rounded_x[PHASE_W-1:0];
      phase_y_7_q <= base_y_6_q + rounded_y[PHASE_W-1:0];
      nco_7_q <= nco_6_q;
    end
  end

  // Stage 8: sine and cosine of the carrier and the return phases
  trig_t derotate_x;
  trig_t derotate_y;
  trig_t return_x;
  trig_t return_y;
  trig_t derotate_x_8_q;
  trig_t derotate_y_8_q;
  trig_t return_x_8_q;
  trig_t return_y_8_q;
  logic [PHASE_W-1:0] return_phase_x;
  logic [PHASE_W-1:0] return_phase_y;

  assign return_phase_x = phase_x_7_q + nco_7_q;
  assign return_phase_y = phase_y_7_q + nco_7_q;

  fd_trig u_trig_derotate_x (
      .phase (phase_x_7_q),
      .cosine(derotate_x.cosine),
      .sine  (derotate_x.sine)
  );

  fd_trig u_trig_derotate_y (
      .phase (phase_y_7_q),
      .cosine(derotate_y.cosine),
      .sine  (derotate_y.sine)
  );

  fd_trig u_trig_return_x (
      .phase (return_phase_x),
      .cosine(return_x.cosine),
      .sine  (return_x.sine)
  );

  fd_trig u_trig_return_y (
      .phase (return_phase_y),
      .cosine(return_y.cosine),
      .sine  (return_y.sine)
  );

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      derotate_x_8_q <= derotate_x;
      derotate_y_8_q <= derotate_y;
      return_x_8_q   <= return_x;
      return_y_8_q   <= return_y;
    end
  end

  // Stage 9: derotation products, the symbols arrive from the delay line
  rotate_product_t product_x_9_q;
  rotate_product_t product_y_9_q;
  cplx_t symbol_x_9_q;
  cplx_t symbol_y_9_q;
  trig_t return_x_9_q;
  trig_t return_y_9_q;
  logic [1:0] format_9_q;
  logic known_9_q;
  known_bits_t known_x_9_q;
  known_bits_t known_y_9_q;

  function automatic rotate_product_t rotate_products(cplx_t symbol, trig_t trig);
    rotate_products.re_cos = ROTATE_W'(symbol.re) * ROTATE_W'(trig.cosine);
    rotate_products.im_sin = ROTATE_W'(symbol.im) * ROTATE_W'(trig.sine);
    rotate_products.im_cos = ROTATE_W'(symbol.im) * ROTATE_W'(trig.cosine);
    rotate_products.re_sin = ROTATE_W'(symbol.re) * ROTATE_W'(trig.sine);
  endfunction

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      product_x_9_q <= rotate_products(in_symbol_x, derotate_x_8_q);
      product_y_9_q <= rotate_products(in_symbol_y, derotate_y_8_q);
      symbol_x_9_q <= in_symbol_x;
      symbol_y_9_q <= in_symbol_y;
      return_x_9_q <= return_x_8_q;
      return_y_9_q <= return_y_8_q;
      format_9_q <= in_format;
      known_9_q <= in_known;
      known_x_9_q <= in_known_x;
      known_y_9_q <= in_known_y;
    end
  end

  // Stage 10: corrected symbols, unlocked blocks pass unchanged
  trig_t return_x_10_q;
  trig_t return_y_10_q;
  logic [1:0] format_10_q;
  logic known_10_q;
  known_bits_t known_x_10_q;
  known_bits_t known_y_10_q;

  function automatic cplx_t derotated(rotate_product_t product);
    derotated.re = round_saturate((ERROR_PRODUCT_W + 1)'(product.re_cos) +
                                  (ERROR_PRODUCT_W + 1)'(product.im_sin));
    derotated.im = round_saturate((ERROR_PRODUCT_W + 1)'(product.im_cos) -
                                  (ERROR_PRODUCT_W + 1)'(product.re_sin));
  endfunction

  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      out_symbol_x <= in_lock ? derotated(product_x_9_q) : symbol_x_9_q;
      out_symbol_y <= in_lock ? derotated(product_y_9_q) : symbol_y_9_q;
      return_x_10_q <= return_x_9_q;
      return_y_10_q <= return_y_9_q;
      format_10_q <= format_9_q;
      known_10_q <= known_9_q;
      known_x_10_q <= known_x_9_q;
      known_y_10_q <= known_y_9_q;
    end
  end

  // Stage 11: decisions and errors
  error_t error_x_11_q;
  error_t error_y_11_q;
  trig_t  return_x_11_q;
  trig_t  return_y_11_q;

  function automatic error_t decision_error(cplx_t symbol, logic [1:0] format, logic known,
                                            known_bits_t bits);
    logic signed [ERROR_W-1:0] decision_re;
    logic signed [ERROR_W-1:0] decision_im;
    if (known) begin
      decision_re = known_level(bits.re);
      decision_im = known_level(bits.im);
    end else begin
      decision_re = decide(symbol.re, format);
      decision_im = decide(symbol.im, format);
    end
    decision_error.re = decision_re - ERROR_W'(symbol.re);
    decision_error.im = decision_im - ERROR_W'(symbol.im);
  endfunction

  always_ff @(posedge clk) begin
    if (stage_valid[7]) begin
      error_x_11_q  <= decision_error(out_symbol_x, format_10_q, known_10_q, known_x_10_q);
      error_y_11_q  <= decision_error(out_symbol_y, format_10_q, known_10_q, known_y_10_q);
      return_x_11_q <= return_x_10_q;
      return_y_11_q <= return_y_10_q;
    end
  end

  // Stage 12: return products
  error_product_t error_product_x_12_q;
  error_product_t error_product_y_12_q;

  function automatic error_product_t return_products(error_t error, trig_t trig);
    return_products.re_cos = ERROR_PRODUCT_W'(error.re) * ERROR_PRODUCT_W'(trig.cosine);
    return_products.im_sin = ERROR_PRODUCT_W'(error.im) * ERROR_PRODUCT_W'(trig.sine);
    return_products.re_sin = ERROR_PRODUCT_W'(error.re) * ERROR_PRODUCT_W'(trig.sine);
    return_products.im_cos = ERROR_PRODUCT_W'(error.im) * ERROR_PRODUCT_W'(trig.cosine);
  endfunction

  always_ff @(posedge clk) begin
    if (stage_valid[8]) begin
      error_product_x_12_q <= return_products(error_x_11_q, return_x_11_q);
      error_product_y_12_q <= return_products(error_y_11_q, return_y_11_q);
    end
  end

  // Stage 13: errors in the equalizer's frame
  function automatic cplx_t returned(error_product_t product);
    returned.re = round_saturate((ERROR_PRODUCT_W + 1)'(product.re_cos) -
                                 (ERROR_PRODUCT_W + 1)'(product.im_sin));
    returned.im = round_saturate((ERROR_PRODUCT_W + 1)'(product.re_sin) +
                                 (ERROR_PRODUCT_W + 1)'(product.im_cos));
  endfunction

  always_ff @(posedge clk) begin
    if (stage_valid[9]) begin
      out_error_x <= returned(error_product_x_12_q);
      out_error_y <= returned(error_product_y_12_q);
    end
  end

endmodule
