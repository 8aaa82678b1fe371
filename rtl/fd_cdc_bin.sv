// One bin of the dispersion filter. It holds the bin's entry of both
// coefficient banks and multiplies the forward bins of both polarizations by
// the entry of the bank that the block selects.
module fd_cdc_bin #(
    parameter int DATA_W = 16,
    parameter int COEFF_W = 13,
    parameter int COEFF_FRAC = 12,
    parameter logic signed [COEFF_W-1:0] FLAT_RE = 4095,
    parameter logic signed [COEFF_W-1:0] FLAT_IM = 0
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 write_enable,
    input  logic                 write_bank,
    input  logic [2*COEFF_W-1:0] write_coeff,
    input  logic                 select,
    input  logic [          1:0] load,
    input  logic [ 2*DATA_W-1:0] x_in,
    input  logic [ 2*DATA_W-1:0] y_in,
    output logic [ 2*DATA_W-1:0] x_out,
    output logic [ 2*DATA_W-1:0] y_out
);

  localparam int BANKS = 2;
  localparam int PRODUCT_W = DATA_W + COEFF_W;
  localparam int WIDE_W = PRODUCT_W + 1;

  typedef fd_math_pkg::fixed_t fixed_t;

  typedef struct packed {
    logic signed [DATA_W-1:0] re;
    logic signed [DATA_W-1:0] im;
  } value_t;

  typedef struct packed {
    logic signed [COEFF_W-1:0] re;
    logic signed [COEFF_W-1:0] im;
  } coeff_t;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] rr;
    logic signed [PRODUCT_W-1:0] ii;
    logic signed [PRODUCT_W-1:0] ri;
    logic signed [PRODUCT_W-1:0] ir;
  } products_t;

  localparam coeff_t FLAT = '{re: FLAT_RE, im: FLAT_IM};

  // Partial products
  function automatic products_t multiply(input value_t value, input coeff_t coeff);
    products_t products;
    products.rr = PRODUCT_W'(value.re) * PRODUCT_W'(coeff.re);
    products.ii = PRODUCT_W'(value.im) * PRODUCT_W'(coeff.im);
    products.ri = PRODUCT_W'(value.re) * PRODUCT_W'(coeff.im);
    products.ir = PRODUCT_W'(value.im) * PRODUCT_W'(coeff.re);
    return products;
  endfunction

  // Rounded product
  function automatic value_t finish(input products_t products);
    fd_math_pkg::fixed_cplx_t rounded;
    value_t value;
    rounded = fd_math_pkg::product_round_saturate(
        fixed_t'(products.rr),
        fixed_t'(products.ii),
        fixed_t'(products.ri),
        fixed_t'(products.ir),
        WIDE_W,
        DATA_W,
        COEFF_FRAC
    );
    value.re = DATA_W'(rounded.re);
    value.im = DATA_W'(rounded.im);
    return value;
  endfunction

  coeff_t [BANKS-1:0] bank_q;
  coeff_t coeff;
  products_t x_products_q1;
  products_t y_products_q1;
  value_t x_q2;
  value_t y_q2;

  // Coefficient banks
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_q[bank] <= FLAT;
      end else if (write_enable && (write_bank == 1'(bank))) begin
        bank_q[bank] <= write_coeff;
      end
    end
  end

  // Bank select
  assign coeff = bank_q[select];

  // Bin products
  always_ff @(posedge clk) begin
    if (load[0]) begin
      x_products_q1 <= multiply(x_in, coeff);
      y_products_q1 <= multiply(y_in, coeff);
    end
  end

  // Final add, rounding and saturation
  always_ff @(posedge clk) begin
    if (load[1]) begin
      x_q2 <= finish(x_products_q1);
      y_q2 <= finish(y_products_q1);
    end
  end

  assign x_out = x_q2;
  assign y_out = y_q2;

endmodule
