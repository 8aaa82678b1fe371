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

  // Stage valids and delay chains, each chain from the stage that forms its value
  localparam int STAGES = 5;
  localparam int SYMBOL_STAGES = 4;
  localparam int CONTROL_STAGES = 2;
  localparam int POWER_STAGES = 2;

  typedef struct packed {
    eq_mode_e mode;
    format_e  format;
  } control_t;

  logic [STAGES-1:0] valid_q;
  cplx_t [SYMBOL_STAGES-1:0] symbol_q;
  control_t [CONTROL_STAGES-1:0] control_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      symbol_q[0]  <= in_symbol;
      control_q[0] <= '{mode: in_mode, format: in_format};
    end
    for (int stage = 1; stage < SYMBOL_STAGES; stage++) begin
      if (valid_q[stage-1]) begin
        symbol_q[stage] <= symbol_q[stage-1];
      end
    end
    for (int stage = 1; stage < CONTROL_STAGES; stage++) begin
      if (valid_q[stage-1]) begin
        control_q[stage] <= control_q[stage-1];
      end
    end
  end

  // Squares
  logic [2*DATA_W-1:0] square_re_q1;
  logic [2*DATA_W-1:0] square_im_q1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      square_re_q1 <= (2 * DATA_W)'(in_symbol.re) * (2 * DATA_W)'(in_symbol.re);
      square_im_q1 <= (2 * DATA_W)'(in_symbol.im) * (2 * DATA_W)'(in_symbol.im);
    end
  end

  // Power, kept to the distance stage
  logic [POWER_STAGES-1:0][POWER_SQ_W-1:0] power_q;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      power_q[0] <= square_re_q1 + square_im_q1;
    end
    for (int stage = 1; stage < POWER_STAGES; stage++) begin
      if (valid_q[stage]) begin
        power_q[stage] <= power_q[stage-1];
      end
    end
  end

  assign out_power = power_q[0];

  // Radius selection, thresholds scaled to the measured power
  logic [POWER_SQ_W-1:0] radius_cma;
  logic [POWER_SQ_W-1:0] radius_16qam;
  logic [POWER_SQ_W-1:0] radius_64qam;
  logic [POWER_SQ_W-1:0] radius_rde;
  logic [POWER_SQ_W-1:0] radius_q3;

  // Ring radius select
  always_comb begin
    case (control_q[1].format)
      FMT_16QAM: radius_cma = CMA_16QAM;
      FMT_64QAM: radius_cma = CMA_64QAM;
      default:   radius_cma = CMA_QPSK;
    endcase

    radius_16qam = RING_16QAM[RINGS_16QAM-1];
    for (int ring = RINGS_16QAM - 2; ring >= 0; ring--) begin
      if (THRESHOLD_W'(power_q[0]) <= in_thresholds.qam16[ring]) begin
        radius_16qam = RING_16QAM[ring];
      end
    end

    radius_64qam = RING_64QAM[RINGS_64QAM-1];
    for (int ring = RINGS_64QAM - 2; ring >= 0; ring--) begin
      if (THRESHOLD_W'(power_q[0]) <= in_thresholds.qam64[ring]) begin
        radius_64qam = RING_64QAM[ring];
      end
    end

    case (control_q[1].format)
      FMT_16QAM: radius_rde = radius_16qam;
      FMT_64QAM: radius_rde = radius_64qam;
      default:   radius_rde = CMA_QPSK;
    endcase
  end

  // Radius register
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      radius_q3 <= (control_q[1].mode == EQ_RDE) ? radius_rde : radius_cma;
    end
  end

  // Distance from the radius
  logic signed [RADIUS_W-1:0] distance_q4;

  // Distance register
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      distance_q4 <= $signed({1'b0, radius_q3}) - $signed({1'b0, power_q[1]});
    end
  end

  // Error products
  logic signed [PRODUCT_W-1:0] product_re_q5;
  logic signed [PRODUCT_W-1:0] product_im_q5;

  // Product register
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      product_re_q5 <= PRODUCT_W'(symbol_q[3].re) * PRODUCT_W'(distance_q4);
      product_im_q5 <= PRODUCT_W'(symbol_q[3].im) * PRODUCT_W'(distance_q4);
    end
  end

  // Rounding and saturation
  function automatic logic signed [ERR_W-1:0] round_saturate(logic signed [PRODUCT_W-1:0] value);
    return ERR_W'(fd_math_pkg::round_saturate(value, PRODUCT_W, ERR_W, ERR_SHIFT));
  endfunction

  // Output register
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      out_error.re <= round_saturate(product_re_q5);
      out_error.im <= round_saturate(product_im_q5);
    end
  end

endmodule
