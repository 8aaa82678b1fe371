// One lane of the carrier recovery pilot stage. It interpolates the lane's
// phase inside its segment and derotates both polarizations by it for the phase search.
module fd_carrier_lane
  import fd_pkg::*;
  import fd_carrier_pkg::*;
(
    input  logic                      clk,
    // Block valid per stage
    input  logic        [        6:0] stage_valid,
    input  segment_t                  in_segment,
    input  logic        [INDEX_W-1:0] in_lane_index,
    input  logic        [PHASE_W-1:0] in_nco_phase,
    // NCO phase lane offset
    input  logic        [PHASE_W-1:0] in_nco_offset,
    input  cplx_t                     in_symbol_x,
    input  cplx_t                     in_symbol_y,
    output cplx_t                     out_symbol_x,
    output cplx_t                     out_symbol_y,
    output logic        [PHASE_W-1:0] out_phase_x,
    output logic        [PHASE_W-1:0] out_phase_y,
    // Return phase into equalizer frame
    output logic        [PHASE_W-1:0] out_return_x,
    output logic        [PHASE_W-1:0] out_return_y
);

  // Local widths
  localparam int DISTANCE_W = INDEX_W;
  localparam int DW_W = PHASE_W + WEIGHT_W + 1;
  localparam int ROTATE_W = DATA_W + TRIG_W;
  localparam int ROUND_W = ROTATE_W + 1;

  // Lookup and product types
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

  // Round and saturate
  function automatic logic signed [DATA_W-1:0] round_saturate(logic signed [ROUND_W-1:0] value);
    return DATA_W'(fd_math_pkg::round_saturate(value, ROUND_W, DATA_W, TRIG_FRAC));
  endfunction

  // Stage 4 segment distance
  logic [GAP_W-1:0] distance_q4;
  logic [RECIP_W-1:0] recip_q4;
  logic signed [PHASE_W-1:0] delta_x_q4;
  logic signed [PHASE_W-1:0] delta_y_q4;
  logic [PHASE_W-1:0] base_x_q4;
  logic [PHASE_W-1:0] base_y_q4;
  logic [PHASE_W-1:0] nco_phase_q4;
  logic [DISTANCE_W-1:0] distance;

  assign distance = in_lane_index - in_segment.position;

  // Segment distance register
  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      distance_q4 <= (distance > DISTANCE_W'(in_segment.gap)) ? in_segment.gap : GAP_W'(distance);
      recip_q4 <= in_segment.recip;
      delta_x_q4 <= in_segment.delta_x;
      delta_y_q4 <= in_segment.delta_y;
      base_x_q4 <= in_segment.base_x;
      base_y_q4 <= in_segment.base_y;
      nco_phase_q4 <= in_nco_phase;
    end
  end

  // Stage 5 weight, NCO phase
  logic [WEIGHT_W-1:0] weight_q5;
  logic signed [PHASE_W-1:0] delta_x_q5;
  logic signed [PHASE_W-1:0] delta_y_q5;
  logic [PHASE_W-1:0] base_x_q5;
  logic [PHASE_W-1:0] base_y_q5;
  logic [PHASE_W-1:0] nco_q5;
  /* verilator lint_off UNUSEDSIGNAL */
  // The distance never exceeds the gap, so the weight fits in 17 bits.
  logic [GAP_W+RECIP_W-1:0] weight;
  /* verilator lint_on UNUSEDSIGNAL */

  assign weight = (GAP_W + RECIP_W)'(distance_q4) * (GAP_W + RECIP_W)'(recip_q4);

  // Weight register
  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      weight_q5 <= weight[WEIGHT_W-1:0];
      delta_x_q5 <= delta_x_q4;
      delta_y_q5 <= delta_y_q4;
      base_x_q5 <= base_x_q4;
      base_y_q5 <= base_y_q4;
      nco_q5 <= nco_phase_q4 + in_nco_offset;
    end
  end

  // Stage 6 step times weight
  logic signed [DW_W-1:0] step_x_q6;
  logic signed [DW_W-1:0] step_y_q6;
  logic [PHASE_W-1:0] base_x_q6;
  logic [PHASE_W-1:0] base_y_q6;
  logic [PHASE_W-1:0] nco_q6;

  // Step register
  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      step_x_q6 <= DW_W'(delta_x_q5) * $signed({1'b0, weight_q5});
      step_y_q6 <= DW_W'(delta_y_q5) * $signed({1'b0, weight_q5});
      base_x_q6 <= base_x_q5;
      base_y_q6 <= base_y_q5;
      nco_q6 <= nco_q5;
    end
  end

  // Stage 7: symbol phase
  logic [PHASE_W-1:0] phase_x_q7;
  logic [PHASE_W-1:0] phase_y_q7;
  logic [PHASE_W-1:0] nco_q7;
  /* verilator lint_off UNUSEDSIGNAL */
  // Phase modulo one turn
  logic signed [DW_W-1:0] rounded_x;
  logic signed [DW_W-1:0] rounded_y;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rounded_x = (step_x_q6 + DW_W'(1 << (PHASE_W - 1))) >>> PHASE_W;
  assign rounded_y = (step_y_q6 + DW_W'(1 << (PHASE_W - 1))) >>> PHASE_W;

  // Phase register
  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      phase_x_q7 <= base_x_q6 + rounded_x[PHASE_W-1:0];
      phase_y_q7 <= base_y_q6 + rounded_y[PHASE_W-1:0];
      nco_q7 <= nco_q6;
    end
  end

  // Stage 8 sine, cosine
  trig_t derotate_x;
  trig_t derotate_y;
  trig_t derotate_x_q8;
  trig_t derotate_y_q8;
  logic [PHASE_W-1:0] phase_x_q8;
  logic [PHASE_W-1:0] phase_y_q8;
  logic [PHASE_W-1:0] nco_q8;

  // Derotation lookups
  fd_trig u_trig_derotate_x (
      .phase (phase_x_q7),
      .cosine(derotate_x.cosine),
      .sine  (derotate_x.sine)
  );

  fd_trig u_trig_derotate_y (
      .phase (phase_y_q7),
      .cosine(derotate_y.cosine),
      .sine  (derotate_y.sine)
  );

  // Lookup register
  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      derotate_x_q8 <= derotate_x;
      derotate_y_q8 <= derotate_y;
      phase_x_q8 <= phase_x_q7;
      phase_y_q8 <= phase_y_q7;
      nco_q8 <= nco_q7;
    end
  end

  // Stage 9 derotation products
  rotate_product_t product_x_q9;
  rotate_product_t product_y_q9;
  logic [PHASE_W-1:0] phase_x_q9;
  logic [PHASE_W-1:0] phase_y_q9;
  logic [PHASE_W-1:0] nco_q9;

  function automatic rotate_product_t rotate_products(cplx_t symbol, trig_t trig);
    rotate_products.re_cos = ROTATE_W'(symbol.re) * ROTATE_W'(trig.cosine);
    rotate_products.im_sin = ROTATE_W'(symbol.im) * ROTATE_W'(trig.sine);
    rotate_products.im_cos = ROTATE_W'(symbol.im) * ROTATE_W'(trig.cosine);
    rotate_products.re_sin = ROTATE_W'(symbol.re) * ROTATE_W'(trig.sine);
  endfunction

  // Product register
  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      product_x_q9 <= rotate_products(in_symbol_x, derotate_x_q8);
      product_y_q9 <= rotate_products(in_symbol_y, derotate_y_q8);
      phase_x_q9 <= phase_x_q8;
      phase_y_q9 <= phase_y_q8;
      nco_q9 <= nco_q8;
    end
  end

  // Stage 10: pilot-derotated symbols
  function automatic cplx_t derotated(rotate_product_t product);
    derotated.re = round_saturate((ROUND_W)'(product.re_cos) + (ROUND_W)'(product.im_sin));
    derotated.im = round_saturate((ROUND_W)'(product.im_cos) - (ROUND_W)'(product.re_sin));
  endfunction

  // Output register
  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      out_symbol_x <= derotated(product_x_q9);
      out_symbol_y <= derotated(product_y_q9);
      out_phase_x <= phase_x_q9;
      out_phase_y <= phase_y_q9;
      out_return_x <= phase_x_q9 + nco_q9;
      out_return_y <= phase_y_q9 + nco_q9;
    end
  end

endmodule
