// Decision of one lane and polarization for the second ML stage. The symbol is
// turned back by the first stage's offset and decided on the lane's full-scale grid.
module fd_carrier_ml_decide
  import fd_pkg::*;
  import fd_carrier_pkg::*;
(
    input  logic                             clk,
    input  logic        [ML_DECIDE_LAT-1:0]  stage_valid,
    input  cplx_t                            in_symbol,
    input  logic        [PHASE_W-1:0]        in_offset,
    input  logic        [        1:0]        in_grid,
    output level_pair_t                      out_level
);

  // Local widths
  localparam int ROTATE_W = DATA_W + TRIG_W;
  localparam int ROUND_W = ROTATE_W + 1;

  typedef struct packed {
    logic signed [TRIG_W-1:0] cosine;
    logic signed [TRIG_W-1:0] sine;
  } trig_t;

  // Round and saturate
  function automatic logic signed [DATA_W-1:0] round_saturate(logic signed [ROUND_W-1:0] value);
    return DATA_W'(fd_math_pkg::round_saturate(value, ROUND_W, DATA_W, TRIG_FRAC));
  endfunction

  // Grid level index, ties up
  function automatic logic signed [LEVEL_W-1:0] level_index(logic signed [DATA_W-1:0] value,
                                                            logic [1:0] grid);
    int unit;
    int half_levels;
    logic signed [LEVEL_W-1:0] level;
    case (grid)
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

  // Stage 1: table lookup
  trig_t trig;
  trig_t trig_q1;
  cplx_t symbol_q1;
  logic [1:0] grid_q1;

  // Offset lookup
  fd_trig u_trig (
      .phase (in_offset),
      .cosine(trig.cosine),
      .sine  (trig.sine)
  );

  // Stage 1 lookup register
  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      trig_q1 <= trig;
      symbol_q1 <= in_symbol;
      grid_q1 <= in_grid;
    end
  end

  // Stage 2: products
  logic signed [ROTATE_W-1:0] re_cos_q2;
  logic signed [ROTATE_W-1:0] im_sin_q2;
  logic signed [ROTATE_W-1:0] im_cos_q2;
  logic signed [ROTATE_W-1:0] re_sin_q2;
  logic [1:0] grid_q2;

  // Stage 2 products
  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      re_cos_q2 <= ROTATE_W'(symbol_q1.re) * ROTATE_W'(trig_q1.cosine);
      im_sin_q2 <= ROTATE_W'(symbol_q1.im) * ROTATE_W'(trig_q1.sine);
      im_cos_q2 <= ROTATE_W'(symbol_q1.im) * ROTATE_W'(trig_q1.cosine);
      re_sin_q2 <= ROTATE_W'(symbol_q1.re) * ROTATE_W'(trig_q1.sine);
      grid_q2 <= grid_q1;
    end
  end

  // Stage 3: turned symbol
  cplx_t turned_q3;
  logic [1:0] grid_q3;

  // Stage 3 turned symbol
  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      turned_q3.re <= round_saturate(ROUND_W'(re_cos_q2) + ROUND_W'(im_sin_q2));
      turned_q3.im <= round_saturate(ROUND_W'(im_cos_q2) - ROUND_W'(re_sin_q2));
      grid_q3 <= grid_q2;
    end
  end

  // Stage 4: level indices
  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      out_level.re <= level_index(turned_q3.re, grid_q3);
      out_level.im <= level_index(turned_q3.im, grid_q3);
    end
  end

endmodule
