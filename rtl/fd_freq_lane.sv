// Derotation of one lane of both polarizations by its NCO phase. Each
// polarization forms its four products in their own stage, and the sums are
// rounded and saturated into the output registers.
module fd_freq_lane
  import fd_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_valid,
    input  logic  [PHASE_W-1:0] in_phase,
    input  cplx_t               in_x,
    input  cplx_t               in_y,
    output cplx_t               out_x,
    output cplx_t               out_y
);

  // Local widths
  localparam int PRODUCT_W = DATA_W + TRIG_W;
  localparam int SUM_W = PRODUCT_W + 1;

  // Product type
  typedef struct packed {
    logic signed [PRODUCT_W-1:0] re_cos;
    logic signed [PRODUCT_W-1:0] im_sin;
    logic signed [PRODUCT_W-1:0] im_cos;
    logic signed [PRODUCT_W-1:0] re_sin;
  } products_t;

  // Complex products
  function automatic products_t multiply(input cplx_t z, input logic signed [TRIG_W-1:0] cosine,
                                         input logic signed [TRIG_W-1:0] sine);
    products_t products;
    products.re_cos = z.re * cosine;
    products.im_sin = z.im * sine;
    products.im_cos = z.im * cosine;
    products.re_sin = z.re * sine;
    return products;
  endfunction

  // Derotation sums
  function automatic cplx_t derotate(input products_t products);
    fd_math_pkg::fixed_cplx_t rounded;
    cplx_t z;
    rounded = fd_math_pkg::derotate_round_saturate(
        fd_math_pkg::fixed_t'(products.re_cos),
        fd_math_pkg::fixed_t'(products.im_sin),
        fd_math_pkg::fixed_t'(products.im_cos),
        fd_math_pkg::fixed_t'(products.re_sin),
        SUM_W,
        DATA_W,
        TRIG_FRAC
    );
    z.re = DATA_W'(rounded.re);
    z.im = DATA_W'(rounded.im);
    return z;
  endfunction

  // Table outputs
  logic signed [TRIG_W-1:0] table_cosine;
  logic signed [TRIG_W-1:0] table_sine;

  // Stage registers
  logic valid_q7;
  logic valid_q8;
  logic signed [TRIG_W-1:0] cosine_q7;
  logic signed [TRIG_W-1:0] sine_q7;
  cplx_t x_q7;
  cplx_t y_q7;
  products_t x_products_q8;
  products_t y_products_q8;

  // Phase lookup
  fd_trig u_trig (
      .phase (in_phase),
      .cosine(table_cosine),
      .sine  (table_sine)
  );

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q7 <= 1'b0;
      valid_q8 <= 1'b0;
    end else begin
      valid_q7 <= in_valid;
      valid_q8 <= valid_q7;
    end
  end

  // Table lookup
  always_ff @(posedge clk) begin
    if (in_valid) begin
      cosine_q7 <= table_cosine;
      sine_q7 <= table_sine;
      x_q7 <= in_x;
      y_q7 <= in_y;
    end
  end

  // Lane products
  always_ff @(posedge clk) begin
    if (valid_q7) begin
      x_products_q8 <= multiply(x_q7, cosine_q7, sine_q7);
      y_products_q8 <= multiply(y_q7, cosine_q7, sine_q7);
    end
  end

  // Sums, rounding and saturation
  always_ff @(posedge clk) begin
    if (valid_q8) begin
      out_x <= derotate(x_products_q8);
      out_y <= derotate(y_products_q8);
    end
  end

endmodule
