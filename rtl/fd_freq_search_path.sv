// One symbol path of the frequency search. It derotates a captured symbol by
// the trial's ramp phase with the same table and rounding as the datapath
// lanes, and returns the squared distance of the result to the nearest point
// of the capture's grid, one component at a time.
module fd_freq_search_path
  import fd_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic        [    PHASE_W-1:0] in_phase,
    input  cplx_t                         in_symbol,
    input  foe_grid_t                     in_grid,
    output logic        [FOE_DIST_W-1:0] out_distance
);

  localparam int PRODUCT_W = DATA_W + TRIG_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int ERROR_W = DATA_W + 1;
  localparam int SQUARE_W = FOE_DIST_W - 1;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] re_cos;
    logic signed [PRODUCT_W-1:0] im_sin;
    logic signed [PRODUCT_W-1:0] im_cos;
    logic signed [PRODUCT_W-1:0] re_sin;
  } products_t;

  // |component| less its nearest grid point, exact in DATA_W + 1 bits
  function automatic logic signed [ERROR_W-1:0] grid_error(input comp_t component,
                                                           input foe_grid_t grid);
    logic signed [ERROR_W-1:0] magnitude;
    logic [FOE_GRID_W-1:0] point;
    magnitude = component[DATA_W-1] ? -ERROR_W'(component) : ERROR_W'(component);
    point = grid.point[0];
    for (int level = 1; level < FOE_GRID_LEVELS; level++) begin
      if (level <= int'(grid.top) && magnitude >= ERROR_W'(grid.threshold[level])) begin
        point = grid.point[level];
      end
    end
    return magnitude - ERROR_W'(point);
  endfunction

  // Squared error
  function automatic logic [SQUARE_W-1:0] square(input logic signed [ERROR_W-1:0] error);
    // The error lies within -1024 ... 2047, so the top product bits are always 0
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [2*ERROR_W-1:0] product;
    /* verilator lint_on UNUSEDSIGNAL */
    product = error * error;
    return SQUARE_W'(product);
  endfunction

  logic signed [TRIG_W-1:0] table_cosine;
  logic signed [TRIG_W-1:0] table_sine;

  logic valid_e3;
  logic valid_e4;
  logic valid_e5;
  logic valid_e6;
  logic valid_e7;
  logic signed [TRIG_W-1:0] cosine_e3;
  logic signed [TRIG_W-1:0] sine_e3;
  cplx_t symbol_e3;
  products_t products_e4;
  fd_math_pkg::fixed_cplx_t rounded;
  cplx_t derotated_e5;
  logic signed [ERROR_W-1:0] error_re_e6;
  logic signed [ERROR_W-1:0] error_im_e6;
  logic [SQUARE_W-1:0] square_re_e7;
  logic [SQUARE_W-1:0] square_im_e7;

  // Ramp phase lookup
  fd_trig u_trig (
      .phase (in_phase),
      .cosine(table_cosine),
      .sine  (table_sine)
  );

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e3 <= 1'b0;
      valid_e4 <= 1'b0;
      valid_e5 <= 1'b0;
      valid_e6 <= 1'b0;
      valid_e7 <= 1'b0;
    end else begin
      valid_e3 <= in_valid;
      valid_e4 <= valid_e3;
      valid_e5 <= valid_e4;
      valid_e6 <= valid_e5;
      valid_e7 <= valid_e6;
    end
  end

  // Table lookup
  always_ff @(posedge clk) begin
    if (in_valid) begin
      cosine_e3 <= table_cosine;
      sine_e3 <= table_sine;
      symbol_e3 <= in_symbol;
    end
  end

  // Derotation products
  always_ff @(posedge clk) begin
    if (valid_e3) begin
      products_e4.re_cos <= symbol_e3.re * cosine_e3;
      products_e4.im_sin <= symbol_e3.im * sine_e3;
      products_e4.im_cos <= symbol_e3.im * cosine_e3;
      products_e4.re_sin <= symbol_e3.re * sine_e3;
    end
  end

  // Sums, rounding and saturation
  assign rounded = fd_math_pkg::derotate_round_saturate(
      fd_math_pkg::fixed_t'(products_e4.re_cos),
      fd_math_pkg::fixed_t'(products_e4.im_sin),
      fd_math_pkg::fixed_t'(products_e4.im_cos),
      fd_math_pkg::fixed_t'(products_e4.re_sin),
      SUM_W,
      DATA_W,
      TRIG_FRAC
  );

  always_ff @(posedge clk) begin
    if (valid_e4) begin
      derotated_e5.re <= DATA_W'(rounded.re);
      derotated_e5.im <= DATA_W'(rounded.im);
    end
  end

  // Grid distance per component
  always_ff @(posedge clk) begin
    if (valid_e5) begin
      error_re_e6 <= grid_error(derotated_e5.re, in_grid);
      error_im_e6 <= grid_error(derotated_e5.im, in_grid);
    end
  end

  // Squares
  always_ff @(posedge clk) begin
    if (valid_e6) begin
      square_re_e7 <= square(error_re_e6);
      square_im_e7 <= square(error_im_e6);
    end
  end

  // Distance
  always_ff @(posedge clk) begin
    if (valid_e7) begin
      out_distance <= FOE_DIST_W'(square_re_e7) + FOE_DIST_W'(square_im_e7);
    end
  end

endmodule
