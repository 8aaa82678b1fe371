// CMA or RDE error of one equalizer output symbol
module fd_eq_error
  import fd_pkg::*;
  import fd_equalizer_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     in_valid,
    input  cplx_t    in_symbol,
    input  eq_mode_e in_mode,
    input  format_e  in_format,
    output err_t     out_error
);

  localparam int PRODUCT_W = DATA_W + RADIUS_W;
  localparam logic signed [PRODUCT_W-1:0] ROUND_HALF = PRODUCT_W'(1) << (ERR_SHIFT - 1);
  localparam logic signed [PRODUCT_W-1:0] ERR_MAX = PRODUCT_W'((1 << (ERR_W - 1)) - 1);
  localparam logic signed [PRODUCT_W-1:0] ERR_MIN = -PRODUCT_W'(1 << (ERR_W - 1));

  // Dispersion constants and rings, squared radius at 512 RMS per component
  localparam logic [POWER_SQ_W-1:0] CMA_QPSK = 24'd524288;
  localparam logic [POWER_SQ_W-1:0] CMA_16QAM = 24'd692221;
  localparam logic [POWER_SQ_W-1:0] CMA_64QAM = 24'd727552;
  localparam int RINGS_16QAM = 3;
  localparam int RINGS_64QAM = 9;
  localparam logic [RINGS_16QAM-1:0][POWER_SQ_W-1:0] RING_16QAM = {
    24'd943938, 24'd524410, 24'd104882
  };
  localparam logic [RINGS_16QAM-2:0][POWER_SQ_W-1:0] THRESHOLD_16QAM = {24'd734174, 24'd314646};
  localparam logic [RINGS_64QAM-1:0][POWER_SQ_W-1:0] RING_64QAM = {
    24'd1229312,
    24'd928256,
    24'd727552,
    24'd627200,
    24'd426496,
    24'd326144,
    24'd225792,
    24'd125440,
    24'd25088
  };
  localparam logic [RINGS_64QAM-2:0][POWER_SQ_W-1:0] THRESHOLD_64QAM = {
    24'd1078784, 24'd827904, 24'd677376, 24'd526848, 24'd376320, 24'd275968, 24'd175616, 24'd75264
  };

  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;

  // Squares
  logic [2*DATA_W-1:0] square_re_s1;
  logic [2*DATA_W-1:0] square_im_s1;
  cplx_t symbol_s1;
  eq_mode_e mode_s1;
  format_e format_s1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      square_re_s1 <= (2 * DATA_W)'(in_symbol.re) * (2 * DATA_W)'(in_symbol.re);
      square_im_s1 <= (2 * DATA_W)'(in_symbol.im) * (2 * DATA_W)'(in_symbol.im);
      symbol_s1 <= in_symbol;
      mode_s1 <= in_mode;
      format_s1 <= in_format;
    end
  end

  // Power
  logic [POWER_SQ_W-1:0] power_s2;
  cplx_t symbol_s2;
  eq_mode_e mode_s2;
  format_e format_s2;

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      power_s2  <= square_re_s1 + square_im_s1;
      symbol_s2 <= symbol_s1;
      mode_s2   <= mode_s1;
      format_s2 <= format_s1;
    end
  end

  // Radius selection
  logic [POWER_SQ_W-1:0] radius_cma;
  logic [POWER_SQ_W-1:0] radius_16qam;
  logic [POWER_SQ_W-1:0] radius_64qam;
  logic [POWER_SQ_W-1:0] radius_rde;
  logic [POWER_SQ_W-1:0] radius_s3;
  logic [POWER_SQ_W-1:0] power_s3;
  cplx_t symbol_s3;

  always_comb begin
    case (format_s2)
      FMT_16QAM: radius_cma = CMA_16QAM;
      FMT_64QAM: radius_cma = CMA_64QAM;
      default:   radius_cma = CMA_QPSK;
    endcase

    radius_16qam = RING_16QAM[RINGS_16QAM-1];
    for (int ring = RINGS_16QAM - 2; ring >= 0; ring--) begin
      if (power_s2 <= THRESHOLD_16QAM[ring]) begin
        radius_16qam = RING_16QAM[ring];
      end
    end

    radius_64qam = RING_64QAM[RINGS_64QAM-1];
    for (int ring = RINGS_64QAM - 2; ring >= 0; ring--) begin
      if (power_s2 <= THRESHOLD_64QAM[ring]) begin
        radius_64qam = RING_64QAM[ring];
      end
    end

    case (format_s2)
      FMT_16QAM: radius_rde = radius_16qam;
      FMT_64QAM: radius_rde = radius_64qam;
      default:   radius_rde = CMA_QPSK;
    endcase
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      radius_s3 <= (mode_s2 == EQ_RDE) ? radius_rde : radius_cma;
      power_s3  <= power_s2;
      symbol_s3 <= symbol_s2;
    end
  end

  // Distance from the radius
  logic signed [RADIUS_W-1:0] distance_s4;
  cplx_t symbol_s4;

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      distance_s4 <= $signed({1'b0, radius_s3}) - $signed({1'b0, power_s3});
      symbol_s4   <= symbol_s3;
    end
  end

  // Error products
  logic signed [PRODUCT_W-1:0] product_re_s5;
  logic signed [PRODUCT_W-1:0] product_im_s5;

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      product_re_s5 <= PRODUCT_W'(symbol_s4.re) * PRODUCT_W'(distance_s4);
      product_im_s5 <= PRODUCT_W'(symbol_s4.im) * PRODUCT_W'(distance_s4);
    end
  end

  // Rounding and saturation
  function automatic logic signed [ERR_W-1:0] round_saturate(logic signed [PRODUCT_W-1:0] value);
    logic signed [PRODUCT_W-1:0] rounded;
    rounded = (value + ROUND_HALF) >>> ERR_SHIFT;
    if (rounded > ERR_MAX) begin
      return ERR_W'(ERR_MAX);
    end else if (rounded < ERR_MIN) begin
      return ERR_W'(ERR_MIN);
    end
    return ERR_W'(rounded);
  endfunction

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      out_error.re <= round_saturate(product_re_s5);
      out_error.im <= round_saturate(product_im_s5);
    end
  end

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
    end
  end

endmodule
