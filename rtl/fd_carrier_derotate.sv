// Derotation of one symbol by a phase, shared by the pilot, ML and output stages.
// The table lookup and the four products are registered here, and the rounded
// symbol is left to the caller's own register.
module fd_carrier_derotate
  import fd_pkg::*;
(
    input  logic               clk,
    // Lookup and product stages
    input  logic [        1:0] stage_valid,
    input  logic [PHASE_W-1:0] in_phase,
    // Symbol at the product stage
    input  cplx_t              in_symbol,
    output cplx_t              out_symbol
);

  // Local widths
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
  } product_t;

  // Round and saturate
  function automatic logic signed [DATA_W-1:0] round_saturate(logic signed [ROUND_W-1:0] value);
    return DATA_W'(fd_math_pkg::round_saturate(value, ROUND_W, DATA_W, TRIG_FRAC));
  endfunction

  // Stage 1 lookup
  trig_t trig;
  trig_t trig_q1;

  fd_trig u_trig (
      .phase (in_phase),
      .cosine(trig.cosine),
      .sine  (trig.sine)
  );

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      trig_q1 <= trig;
    end
  end

  // Stage 2 products
  product_t product_q2;

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      product_q2.re_cos <= ROTATE_W'(in_symbol.re) * ROTATE_W'(trig_q1.cosine);
      product_q2.im_sin <= ROTATE_W'(in_symbol.im) * ROTATE_W'(trig_q1.sine);
      product_q2.im_cos <= ROTATE_W'(in_symbol.im) * ROTATE_W'(trig_q1.cosine);
      product_q2.re_sin <= ROTATE_W'(in_symbol.re) * ROTATE_W'(trig_q1.sine);
    end
  end

  // Rounded symbol
  assign out_symbol.re = round_saturate(ROUND_W'(product_q2.re_cos) + ROUND_W'(product_q2.im_sin));
  assign out_symbol.im = round_saturate(ROUND_W'(product_q2.im_cos) - ROUND_W'(product_q2.re_sin));

endmodule
