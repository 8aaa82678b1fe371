// Equalizer output error
module fd_eq_error
  import fd_pkg::*;
  import fd_equalizer_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  cplx_t                             in_symbol,
    input  eq_mode_e                          in_mode,
    input  format_e                           in_format,
    input  ring_thresholds_t                  in_thresholds,
    output logic             [POWER_SQ_W-1:0] out_power,
    output err_t                              out_error
);

  // Local widths
  localparam int PRODUCT_W = DATA_W + RADIUS_W;

  // Dispersion constants and rings
  localparam logic [POWER_SQ_W-1:0] CMA_QPSK = 24'd524288;
  localparam logic [POWER_SQ_W-1:0] CMA_16QAM = 24'd692221;
  localparam logic [POWER_SQ_W-1:0] CMA_64QAM = 24'd727552;
  localparam int RINGS_16QAM = 3;
  localparam int RINGS_64QAM = 9;
  localparam logic [RINGS_16QAM-1:0][POWER_SQ_W-1:0] RING_16QAM = {
    24'd943938, 24'd524410, 24'd104882
  };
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

  // Stage registers
  logic valid_q1;
  logic valid_q2;
  logic valid_q3;
  logic valid_q4;
  logic valid_q5;

  // Stage 1 squares
  logic [2*DATA_W-1:0] square_re_q1;
  logic [2*DATA_W-1:0] square_im_q1;
  cplx_t symbol_q1;
  eq_mode_e mode_q1;
  format_e format_q1;

  // Squares register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      square_re_q1 <= (2 * DATA_W)'(in_symbol.re) * (2 * DATA_W)'(in_symbol.re);
      square_im_q1 <= (2 * DATA_W)'(in_symbol.im) * (2 * DATA_W)'(in_symbol.im);
      symbol_q1 <= in_symbol;
      mode_q1 <= in_mode;
      format_q1 <= in_format;
    end
  end

  // Stage 2 power
  logic [POWER_SQ_W-1:0] power_q2;
  cplx_t symbol_q2;
  eq_mode_e mode_q2;
  format_e format_q2;

  // Power register
  always_ff @(posedge clk) begin
    if (valid_q1) begin
      power_q2  <= square_re_q1 + square_im_q1;
      symbol_q2 <= symbol_q1;
      mode_q2   <= mode_q1;
      format_q2 <= format_q1;
    end
  end

  assign out_power = power_q2;

  // Radius selection, thresholds scaled to the measured power
  logic [POWER_SQ_W-1:0] radius_cma;
  logic [POWER_SQ_W-1:0] radius_16qam;
  logic [POWER_SQ_W-1:0] radius_64qam;
  logic [POWER_SQ_W-1:0] radius_rde;
  logic [POWER_SQ_W-1:0] radius_q3;
  logic [POWER_SQ_W-1:0] power_q3;
  cplx_t symbol_q3;

  // Ring radius select
  always_comb begin
    case (format_q2)
      FMT_16QAM: radius_cma = CMA_16QAM;
      FMT_64QAM: radius_cma = CMA_64QAM;
      default:   radius_cma = CMA_QPSK;
    endcase

    radius_16qam = RING_16QAM[RINGS_16QAM-1];
    for (int ring = RINGS_16QAM - 2; ring >= 0; ring--) begin
      if (THRESHOLD_W'(power_q2) <= in_thresholds.qam16[ring]) begin
        radius_16qam = RING_16QAM[ring];
      end
    end

    radius_64qam = RING_64QAM[RINGS_64QAM-1];
    for (int ring = RINGS_64QAM - 2; ring >= 0; ring--) begin
      if (THRESHOLD_W'(power_q2) <= in_thresholds.qam64[ring]) begin
        radius_64qam = RING_64QAM[ring];
      end
    end

    case (format_q2)
      FMT_16QAM: radius_rde = radius_16qam;
      FMT_64QAM: radius_rde = radius_64qam;
      default:   radius_rde = CMA_QPSK;
    endcase
  end

  // Radius register
  always_ff @(posedge clk) begin
    if (valid_q2) begin
      radius_q3 <= (mode_q2 == EQ_RDE) ? radius_rde : radius_cma;
      power_q3  <= power_q2;
      symbol_q3 <= symbol_q2;
    end
  end

  // Distance from the radius
  logic signed [RADIUS_W-1:0] distance_q4;
  cplx_t symbol_q4;

  // Distance register
  always_ff @(posedge clk) begin
    if (valid_q3) begin
      distance_q4 <= $signed({1'b0, radius_q3}) - $signed({1'b0, power_q3});
      symbol_q4   <= symbol_q3;
    end
  end

  // Error products
  logic signed [PRODUCT_W-1:0] product_re_q5;
  logic signed [PRODUCT_W-1:0] product_im_q5;

  // Product register
  always_ff @(posedge clk) begin
    if (valid_q4) begin
      product_re_q5 <= PRODUCT_W'(symbol_q4.re) * PRODUCT_W'(distance_q4);
      product_im_q5 <= PRODUCT_W'(symbol_q4.im) * PRODUCT_W'(distance_q4);
    end
  end

  // Rounding and saturation
  function automatic logic signed [ERR_W-1:0] round_saturate(logic signed [PRODUCT_W-1:0] value);
    return ERR_W'(fd_math_pkg::round_saturate(value, PRODUCT_W, ERR_W, ERR_SHIFT));
  endfunction

  // Output register
  always_ff @(posedge clk) begin
    if (valid_q5) begin
      out_error.re <= round_saturate(product_re_q5);
      out_error.im <= round_saturate(product_im_q5);
    end
  end

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
      valid_q4 <= 1'b0;
      valid_q5 <= 1'b0;
    end else begin
      valid_q1 <= in_valid;
      valid_q2 <= valid_q1;
      valid_q3 <= valid_q2;
      valid_q4 <= valid_q3;
      valid_q5 <= valid_q4;
    end
  end

endmodule
