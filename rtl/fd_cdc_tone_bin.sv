// Clock tone products of one bin pair, k and k + FFT_N/2, for the four
// polarization pairs. The 32-bit sums cannot wrap within the bin bounds.
module fd_cdc_tone_bin
  import fd_pkg::*;
#(
    parameter int VALUE_W = 16
) (
    input  logic                  clk,
    input  logic  [          1:0] load,
    input  logic  [2*VALUE_W-1:0] x_low,
    input  logic  [2*VALUE_W-1:0] x_high,
    input  logic  [2*VALUE_W-1:0] y_low,
    input  logic  [2*VALUE_W-1:0] y_high,
    output tone_t                 xx,
    output tone_t                 xy,
    output tone_t                 yx,
    output tone_t                 yy
);

  // Local sizes
  localparam int PAIRS = 4;
  localparam int SUM_W = 32;

  // Value and product types
  typedef struct packed {
    logic signed [VALUE_W-1:0] re;
    logic signed [VALUE_W-1:0] im;
  } value_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] rr;
    logic signed [SUM_W-1:0] ii;
    logic signed [SUM_W-1:0] ir;
    logic signed [SUM_W-1:0] ri;
  } products_t;

  // a times conj(b)
  function automatic products_t conjugate_products(input value_t low, input value_t high);
    products_t products;
    products.rr = SUM_W'(low.re) * SUM_W'(high.re);
    products.ii = SUM_W'(low.im) * SUM_W'(high.im);
    products.ir = SUM_W'(low.im) * SUM_W'(high.re);
    products.ri = SUM_W'(low.re) * SUM_W'(high.im);
    return products;
  endfunction

  // Bin pair operands
  value_t [PAIRS-1:0] low;
  value_t [PAIRS-1:0] high;
  products_t [PAIRS-1:0] products_q1;
  tone_t [PAIRS-1:0] tone_q2;

  assign low  = {x_low, x_low, y_low, y_low};
  assign high = {x_high, y_high, x_high, y_high};

  // Pair products
  always_ff @(posedge clk) begin
    if (load[0]) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        products_q1[pair] <= conjugate_products(low[pair], high[pair]);
      end
    end
  end

  // Complex sums
  always_ff @(posedge clk) begin
    if (load[1]) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        tone_q2[pair].re <= products_q1[pair].rr + products_q1[pair].ii;
        tone_q2[pair].im <= products_q1[pair].ir - products_q1[pair].ri;
      end
    end
  end

  // Tone matrix outputs
  assign xx = tone_q2[3];
  assign xy = tone_q2[2];
  assign yx = tone_q2[1];
  assign yy = tone_q2[0];

endmodule
