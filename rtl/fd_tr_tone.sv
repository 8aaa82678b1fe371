// Sampling phase from the four clock tone sums. The sums are averaged over
// blocks, then share one block exponent, and the determinant of the tone
// matrix goes through the CORDIC. Half the determinant phase is the sampling
// phase modulo half a symbol, which is the CORDIC angle read with one more
// fraction bit.
module fd_tr_tone
  import fd_pkg::*;
#(
    parameter int AVERAGE_SHIFT = 0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  tone_fb_t               cdc_tr_tone,
    output logic                   phase_valid,
    output logic     [  SEQ_W-1:0] phase_seq,
    output logic     [PHASE_W-1:0] phase
);

  // Local widths
  localparam int TONE_W = 32;
  localparam int AVERAGE_W = TONE_W + AVERAGE_SHIFT;
  localparam int COMPONENTS = 8;
  localparam int REDUCED_W = 16;
  localparam int PRODUCT_W = 2 * REDUCED_W;
  localparam int DET_W = PRODUCT_W + 2;
  localparam int DET_SHIFT = 10;
  localparam int CORDIC_W = DET_W - DET_SHIFT;
  localparam int LENGTH_W = $clog2(AVERAGE_W + 1);

  // Tone types
  typedef logic signed [TONE_W-1:0] tone_value_t;
  typedef logic signed [AVERAGE_W-1:0] average_t;
  typedef logic signed [REDUCED_W-1:0] reduced_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [DET_W-1:0] det_t;

  // Tone average, in the cycle of the tone so that the tone path keeps its latency.
  tone_value_t [COMPONENTS-1:0] component;
  average_t [COMPONENTS-1:0] average;

  // Tone components
  assign component = {
    cdc_tr_tone.xx.re,
    cdc_tr_tone.xx.im,
    cdc_tr_tone.xy.re,
    cdc_tr_tone.xy.im,
    cdc_tr_tone.yx.re,
    cdc_tr_tone.yx.im,
    cdc_tr_tone.yy.re,
    cdc_tr_tone.yy.im
  };

  // Unaveraged tone
  if (AVERAGE_SHIFT == 0) begin : g_single
    always_comb begin
      for (int c = 0; c < COMPONENTS; c++) begin
        average[c] = average_t'(component[c]);
      end
    end
  end else begin : g_average
    average_t [COMPONENTS-1:0] average_q;

    // Running average
    always_comb begin
      for (int c = 0; c < COMPONENTS; c++) begin
        average[c] = average_q[c] - (average_q[c] >>> AVERAGE_SHIFT) + average_t'(component[c]);
      end
    end

    // Average register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        average_q <= '0;
      end else if (cdc_tr_tone.valid) begin
        average_q <= average;
      end
    end
  end

  // Common block exponent
  logic [AVERAGE_W-1:0] magnitude_or;
  logic [LENGTH_W-1:0] length;
  logic [LENGTH_W-1:0] shift;
  reduced_t [COMPONENTS-1:0] reduced;

  // Block exponent
  always_comb begin
    magnitude_or = '0;
    for (int c = 0; c < COMPONENTS; c++) begin
      magnitude_or = magnitude_or | (average[c] ^ {AVERAGE_W{average[c][AVERAGE_W-1]}});
    end
    length = '0;
    for (int bit_index = 0; bit_index < AVERAGE_W; bit_index++) begin
      if (magnitude_or[bit_index]) begin
        length = LENGTH_W'(bit_index + 1);
      end
    end
    shift = (length > LENGTH_W'(REDUCED_W - 1)) ? length - LENGTH_W'(REDUCED_W - 1) : '0;
    for (int c = 0; c < COMPONENTS; c++) begin
      reduced[c] = REDUCED_W'(average[c] >>> shift);
    end
  end

  // Stage registers
  logic [2:0] valid_q;
  logic [2:0][SEQ_W-1:0] seq_q;
  reduced_t [COMPONENTS-1:0] reduced_q;
  product_t [COMPONENTS-1:0] product_q;
  det_t det_re_q;
  det_t det_im_q;

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], cdc_tr_tone.valid};
    end
  end

  // Reduced register
  always_ff @(posedge clk) begin
    if (cdc_tr_tone.valid) begin
      reduced_q <= reduced;
      seq_q[0]  <= cdc_tr_tone.seq;
    end
    if (valid_q[0]) begin
      seq_q[1] <= seq_q[0];
    end
    if (valid_q[1]) begin
      seq_q[2] <= seq_q[1];
    end
  end

  // Products xx·yy and xy·yx
  localparam int XX_RE = 7;
  localparam int XX_IM = 6;
  localparam int XY_RE = 5;
  localparam int XY_IM = 4;
  localparam int YX_RE = 3;
  localparam int YX_IM = 2;
  localparam int YY_RE = 1;
  localparam int YY_IM = 0;

  // Products register
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      product_q[0] <= product_t'(reduced_q[XX_RE]) * product_t'(reduced_q[YY_RE]);
      product_q[1] <= product_t'(reduced_q[XX_IM]) * product_t'(reduced_q[YY_IM]);
      product_q[2] <= product_t'(reduced_q[XX_RE]) * product_t'(reduced_q[YY_IM]);
      product_q[3] <= product_t'(reduced_q[XX_IM]) * product_t'(reduced_q[YY_RE]);
      product_q[4] <= product_t'(reduced_q[XY_RE]) * product_t'(reduced_q[YX_RE]);
      product_q[5] <= product_t'(reduced_q[XY_IM]) * product_t'(reduced_q[YX_IM]);
      product_q[6] <= product_t'(reduced_q[XY_RE]) * product_t'(reduced_q[YX_IM]);
      product_q[7] <= product_t'(reduced_q[XY_IM]) * product_t'(reduced_q[YX_RE]);
    end
  end

  // Determinant register
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      det_re_q <= (det_t'(product_q[0]) - det_t'(product_q[1]))
          - (det_t'(product_q[4]) - det_t'(product_q[5]));
      det_im_q <= (det_t'(product_q[2]) + det_t'(product_q[3]))
          - (det_t'(product_q[6]) + det_t'(product_q[7]));
    end
  end

  // CORDIC angle
  logic cordic_valid;
  logic [PHASE_W-1:0] cordic_phase;
  // Magnitude unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CORDIC_W+1:0] cordic_magnitude;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CORDIC_LAT-1:0][SEQ_W-1:0] cordic_seq_q;
  logic [CORDIC_LAT-1:0] cordic_valid_q;

  // Determinant angle
  fd_cordic #(
      .IN_W(CORDIC_W)
  ) u_cordic (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (valid_q[2]),
      .in_x         (CORDIC_W'(det_re_q >>> DET_SHIFT)),
      .in_y         (CORDIC_W'(det_im_q >>> DET_SHIFT)),
      .out_valid    (cordic_valid),
      .out_phase    (cordic_phase),
      .out_magnitude(cordic_magnitude)
  );

  // CORDIC side valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_valid_q <= '0;
    end else begin
      cordic_valid_q <= {cordic_valid_q[CORDIC_LAT-2:0], valid_q[2]};
    end
  end

  // CORDIC side sequence
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      cordic_seq_q[0] <= seq_q[2];
    end
    for (int stage = 1; stage < CORDIC_LAT; stage++) begin
      if (cordic_valid_q[stage-1]) begin
        cordic_seq_q[stage] <= cordic_seq_q[stage-1];
      end
    end
  end

  // Output assignments
  assign phase_valid = cordic_valid;
  assign phase_seq   = cordic_seq_q[CORDIC_LAT-1];
  assign phase       = cordic_phase;

endmodule
