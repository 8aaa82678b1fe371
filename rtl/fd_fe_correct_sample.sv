// DC removal, gain and projection of one sample
module fd_fe_correct_sample
  import fd_pkg::*;
#(
    localparam int IN_W   = 13,
    localparam int FREE_W = 14,
    localparam int GAIN_W = 16,
    localparam int RHO_W  = 16
) (
    input  logic                     clk,
    input  logic        [       4:0] stage_valid,
    input  logic        [  IN_W-1:0] in_i,
    input  logic        [  IN_W-1:0] in_q,
    input  logic signed [FREE_W-1:0] dc_i,
    input  logic signed [FREE_W-1:0] dc_q,
    input  logic        [GAIN_W-1:0] gain_i,
    input  logic        [GAIN_W-1:0] gain_q,
    input  logic signed [ RHO_W-1:0] rho,
    output logic        [FREE_W-1:0] free_i,
    output logic        [FREE_W-1:0] free_q,
    output cplx_t                    out_sample
);

  // Local sizes
  localparam int GAIN_FRAC = 12;
  localparam int GAIN_HALF = 1 << (GAIN_FRAC - 1);
  localparam int RHO_FRAC = 14;
  localparam int RHO_HALF = 1 << (RHO_FRAC - 1);
  localparam int PROJ_W = 16;
  localparam int GAIN_PRODUCT_W = FREE_W + GAIN_W + 1;
  localparam int RHO_PRODUCT_W = FREE_W + RHO_W;
  localparam int Q_PRODUCT_W = PROJ_W + GAIN_W + 1;

  // Value types
  typedef logic signed [FREE_W-1:0] free_t;
  typedef logic signed [PROJ_W-1:0] proj_t;
  typedef logic signed [GAIN_PRODUCT_W-1:0] gain_product_t;
  typedef logic signed [RHO_PRODUCT_W-1:0] rho_product_t;
  typedef logic signed [Q_PRODUCT_W-1:0] q_product_t;

  // Output saturation
  function automatic comp_t saturate(q_product_t value);
    return DATA_W'(fd_math_pkg::saturate(value, DATA_W));
  endfunction

  // Stage registers
  free_t free_i_q;
  free_t free_q_q;
  gain_product_t i_product_q;
  rho_product_t rho_product_q;
  free_t b_q6;
  comp_t i_q7;
  proj_t proj_q;
  comp_t i_q8;
  q_product_t q_product_q;
  cplx_t out_q;

  // DC subtraction
  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      free_i_q <= free_t'($signed(in_i)) - dc_i;
      free_q_q <= free_t'($signed(in_q)) - dc_q;
    end
  end

  // Gain and projection products
  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      i_product_q <= gain_product_t'(free_i_q) * gain_product_t'($signed({1'b0, gain_i}));
      rho_product_q <= rho_product_t'(free_i_q) * rho_product_t'(rho);
      b_q6 <= free_q_q;
    end
  end

  // I rounding and projection difference
  gain_product_t i_rounded;
  q_product_t q_rounded;

  // Stage 7 rounding
  assign i_rounded = (i_product_q + gain_product_t'(GAIN_HALF)) >>> GAIN_FRAC;
  assign q_rounded = (q_product_q + q_product_t'(GAIN_HALF)) >>> GAIN_FRAC;

  // Output stage register
  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      i_q7   <= saturate(q_product_t'(i_rounded));
      proj_q <= proj_t'(b_q6) - proj_t'((rho_product_q + rho_product_t'(RHO_HALF)) >>> RHO_FRAC);
    end
  end

  // Q gain product
  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      q_product_q <= q_product_t'(proj_q) * q_product_t'($signed({1'b0, gain_q}));
      i_q8 <= i_q7;
    end
  end

  // Q rounding and output register
  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      out_q.re <= i_q8;
      out_q.im <= saturate(q_rounded);
    end
  end

  // Free sample outputs
  assign free_i = free_i_q;
  assign free_q = free_q_q;
  assign out_sample = out_q;

endmodule
