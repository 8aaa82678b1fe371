// Phase search metrics of one lane and polarization. The symbol is reduced to 9
// bits and turned by all 16 test angles with constant multipliers. Each result
// is decided on the lane's grid in reduced units, and the clipped error gives a
// squared distance per angle.
module fd_carrier_search_lane
  import fd_pkg::*;
  import fd_carrier_pkg::*;
(
    input  logic                                clk,
    // Symbol valid per stage
    input  logic            [SEARCH_LAT-1:0]    stage_valid,
    input  cplx_t                               in_symbol,
    // Grid, QPSK on known lane
    input  logic            [           1:0]    in_format,
    output metric_t         [  TEST_ANGLES-1:0] out_metric,
    output level_pair_t     [  TEST_ANGLES-1:0] out_level
);

  // Local sizes
  localparam int REDUCE_SHIFT = 3;
  localparam int COEFF_W = 10;
  localparam int TURN_W = REDUCED_W + COEFF_W;
  localparam int SUM_W = TURN_W + 1;
  localparam int ROUND_SHIFT = 8;
  localparam int DEVIATION_W = TEST_W + 1;
  localparam int CLIP = 63;
  localparam int CLIP_W = 6;
  localparam int COEFFS = TEST_ANGLES / 2 + 1;

  // Product and level types
  typedef logic signed [TURN_W-1:0] product_t;

  typedef struct packed {
    logic signed [DEVIATION_W-1:0] re;
    logic signed [DEVIATION_W-1:0] im;
  } deviation_t;

  typedef struct packed {
    logic [CLIP_W-1:0] re;
    logic [CLIP_W-1:0] im;
  } clipped_t;

  // round(256 cos(a pi/32)), round(256 sin(a pi/32))
  typedef int coeff_table_t[COEFFS];
  localparam coeff_table_t COSINE = '{256, 255, 251, 245, 237, 226, 213, 198, 181};
  localparam coeff_table_t SINE = '{0, 25, 50, 74, 98, 121, 142, 162, 181};

  // Angle helpers
  function automatic int angle_step(int angle);
    return (angle < TEST_ANGLES / 2) ? angle : angle - TEST_ANGLES;
  endfunction

  function automatic int abs_int(int value);
    return (value < 0) ? -value : value;
  endfunction

  // Reduced level and deviation, ties up
  function automatic logic signed [LEVEL_W-1:0] reduced_level(logic signed [TEST_W-1:0] value,
                                                              logic [1:0] format);
    int unit;
    int half_levels;
    logic signed [LEVEL_W-1:0] level;
    case (format)
      FMT_16QAM: begin
        unit = REDUCED_UNIT_16QAM;
        half_levels = 2;
      end
      FMT_64QAM: begin
        unit = REDUCED_UNIT_64QAM;
        half_levels = 4;
      end
      default: begin
        unit = REDUCED_UNIT_QPSK;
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

  // Deviation and clipping
  function automatic logic signed [DEVIATION_W-1:0] deviation(logic signed [TEST_W-1:0] value,
                                                              logic signed [LEVEL_W-1:0] level,
                                                              logic [1:0] format);
    int unit;
    case (format)
      FMT_16QAM: unit = REDUCED_UNIT_16QAM;
      FMT_64QAM: unit = REDUCED_UNIT_64QAM;
      default:   unit = REDUCED_UNIT_QPSK;
    endcase
    return DEVIATION_W'(int'(value) - (2 * int'(level) + 1) * unit);
  endfunction

  function automatic logic [CLIP_W-1:0] clip(logic signed [DEVIATION_W-1:0] value);
    logic [DEVIATION_W-1:0] magnitude;
    magnitude = (value < 0) ? DEVIATION_W'(-value) : DEVIATION_W'(value);
    return (magnitude > DEVIATION_W'(CLIP)) ? CLIP_W'(CLIP) : magnitude[CLIP_W-1:0];
  endfunction

  // Stage 1 constant products
  product_t [COEFFS-1:0] re_cos_q1;
  product_t [COEFFS-1:0] im_cos_q1;
  product_t [COEFFS-1:0] re_sin_q1;
  product_t [COEFFS-1:0] im_sin_q1;
  logic [1:0] format_q1;
  logic signed [REDUCED_W-1:0] reduced_re;
  logic signed [REDUCED_W-1:0] reduced_im;

  // Reduced symbol
  assign reduced_re = REDUCED_W'(in_symbol.re >>> REDUCE_SHIFT);
  assign reduced_im = REDUCED_W'(in_symbol.im >>> REDUCE_SHIFT);

  // Constant products register
  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      for (int coeff = 0; coeff < COEFFS; coeff++) begin
        re_cos_q1[coeff] <= TURN_W'(reduced_re) * TURN_W'(COSINE[coeff]);
        im_cos_q1[coeff] <= TURN_W'(reduced_im) * TURN_W'(COSINE[coeff]);
        re_sin_q1[coeff] <= TURN_W'(reduced_re) * TURN_W'(SINE[coeff]);
        im_sin_q1[coeff] <= TURN_W'(reduced_im) * TURN_W'(SINE[coeff]);
      end
      format_q1 <= in_format;
    end
  end

  // Stage 2 test rotations
  test_symbol_t [TEST_ANGLES-1:0] test_q2;
  logic [1:0] format_q2;

  // Test rotation
  function automatic test_symbol_t test_rotation(
      product_t [COEFFS-1:0] re_cos, product_t [COEFFS-1:0] im_cos,
      product_t [COEFFS-1:0] re_sin, product_t [COEFFS-1:0] im_sin, int angle);
    int step;
    logic signed [SUM_W-1:0] sum_re;
    logic signed [SUM_W-1:0] sum_im;
    step = angle_step(angle);
    if (step >= 0) begin
      sum_re = SUM_W'(re_cos[abs_int(step)]) + SUM_W'(im_sin[abs_int(step)]);
      sum_im = SUM_W'(im_cos[abs_int(step)]) - SUM_W'(re_sin[abs_int(step)]);
    end else begin
      sum_re = SUM_W'(re_cos[abs_int(step)]) - SUM_W'(im_sin[abs_int(step)]);
      sum_im = SUM_W'(im_cos[abs_int(step)]) + SUM_W'(re_sin[abs_int(step)]);
    end
    // The rotated value stays within 10 bits, so the top bits are only sign.
    test_rotation.re = TEST_W'((sum_re + SUM_W'(1 << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT);
    test_rotation.im = TEST_W'((sum_im + SUM_W'(1 << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT);
  endfunction

  // Rotation register
  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      for (int angle = 0; angle < TEST_ANGLES; angle++) begin
        test_q2[angle] <= test_rotation(re_cos_q1, im_cos_q1, re_sin_q1, im_sin_q1, angle);
      end
      format_q2 <= format_q1;
    end
  end

  // Stage 3: levels and deviations
  level_pair_t [TEST_ANGLES-1:0] level_q3;
  deviation_t [TEST_ANGLES-1:0] deviation_q3;
  level_pair_t [TEST_ANGLES-1:0] level;

  // Decisions per angle
  always_comb begin
    for (int angle = 0; angle < TEST_ANGLES; angle++) begin
      level[angle].re = reduced_level(test_q2[angle].re, format_q2);
      level[angle].im = reduced_level(test_q2[angle].im, format_q2);
    end
  end

  // Level and distance register
  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      level_q3 <= level;
      for (int angle = 0; angle < TEST_ANGLES; angle++) begin
        deviation_q3[angle].re <= deviation(test_q2[angle].re, level[angle].re, format_q2);
        deviation_q3[angle].im <= deviation(test_q2[angle].im, level[angle].im, format_q2);
      end
    end
  end

  // Stage 4: clipped magnitudes
  level_pair_t [TEST_ANGLES-1:0] level_q4;
  clipped_t [TEST_ANGLES-1:0] clipped_q4;

  // Output register
  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      level_q4 <= level_q3;
      for (int angle = 0; angle < TEST_ANGLES; angle++) begin
        clipped_q4[angle].re <= clip(deviation_q3[angle].re);
        clipped_q4[angle].im <= clip(deviation_q3[angle].im);
      end
    end
  end

  // Stage 5: squared distances
  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      out_level <= level_q4;
      for (int angle = 0; angle < TEST_ANGLES; angle++) begin
        out_metric[angle] <= METRIC_W'(clipped_q4[angle].re) * METRIC_W'(clipped_q4[angle].re)
            + METRIC_W'(clipped_q4[angle].im) * METRIC_W'(clipped_q4[angle].im);
      end
    end
  end

endmodule
