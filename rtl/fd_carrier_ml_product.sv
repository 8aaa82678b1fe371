// ML term of one lane and polarization, z' conj(alpha + j beta), with the
// decision in odd levels.
module fd_carrier_ml_product
  import fd_pkg::*;
  import fd_carrier_pkg::*;
(
    input  logic                         clk,
    input  logic        [ML_PRODUCT_LAT-1:0] stage_valid,
    input  cplx_t                        in_symbol,
    input  level_pair_t                  in_level,
    output ml_product_t                  out_product
);

  // Local widths
  localparam int ODD_W = LEVEL_W + 1;
  localparam int TERM_W = DATA_W + ODD_W;

  typedef logic signed [TERM_W-1:0] term_t;

  // Odd level value
  function automatic logic signed [ODD_W-1:0] odd_level(logic signed [LEVEL_W-1:0] level);
    return (ODD_W'(level) <<< 1) + ODD_W'(1);
  endfunction

  // Stage 1 partial products
  term_t re_alpha_q1;
  term_t im_beta_q1;
  term_t im_alpha_q1;
  term_t re_beta_q1;

  // Partial products
  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      re_alpha_q1 <= TERM_W'(in_symbol.re) * TERM_W'(odd_level(in_level.re));
      im_beta_q1  <= TERM_W'(in_symbol.im) * TERM_W'(odd_level(in_level.im));
      im_alpha_q1 <= TERM_W'(in_symbol.im) * TERM_W'(odd_level(in_level.re));
      re_beta_q1  <= TERM_W'(in_symbol.re) * TERM_W'(odd_level(in_level.im));
    end
  end

  // Stage 2 exact sums
  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      out_product.re <= ML_PRODUCT_W'(re_alpha_q1 + im_beta_q1);
      out_product.im <= ML_PRODUCT_W'(im_alpha_q1 - re_beta_q1);
    end
  end

endmodule
