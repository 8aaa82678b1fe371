// Tap-energy centroid of the X row for timing recovery. The energy of each
// tap pair and its distance-weighted sum are formed from the coefficients,
// and the offset 16·N/D is found bit by bit, one quotient bit per stage,
// because the unit has no divider.
module fd_eq_centroid
  import fd_pkg::*;
  import fd_equalizer_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  logic         [   SEQ_W-1:0] in_seq,
    input  logic                        in_enable,
    input  coef_set_t                   in_coef,
    output centroid_fb_t                out_centroid,
    output logic         [MIRROR_W-1:0] out_mirror
);

  localparam int SQUARE_W = 2 * COEF_W;
  localparam int ENERGY_W = SQUARE_W + 1;
  localparam int WEIGHT_W = ENERGY_W + 4;
  localparam int TREE_LEVELS = $clog2(TAPS);
  localparam int TREE_LATENCY = (TREE_LEVELS + 1) / 2;
  localparam int SUM_W = WEIGHT_W + TREE_LEVELS;
  localparam int QUOTIENT_W = 7;
  localparam int SCALE_SHIFT = 4;
  localparam int REMAINDER_W = SUM_W + SCALE_SHIFT;
  localparam int OFFSET_W = 8;
  localparam int MIRROR_SHIFT = 3;
  localparam int MIRROR_ROUND = 1 << (MIRROR_SHIFT - 1);

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic enable;
  } tag_t;

  // Squares of the X row components
  logic [TAPS-1:0][3:0][SQUARE_W-1:0] square_s1;
  logic valid_s1;
  tag_t tag_s1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        square_s1[tap][0] <= SQUARE_W'(in_coef[FILTER_XX][tap].re)
            * SQUARE_W'(in_coef[FILTER_XX][tap].re);
        square_s1[tap][1] <= SQUARE_W'(in_coef[FILTER_XX][tap].im)
            * SQUARE_W'(in_coef[FILTER_XX][tap].im);
        square_s1[tap][2] <= SQUARE_W'(in_coef[FILTER_XY][tap].re)
            * SQUARE_W'(in_coef[FILTER_XY][tap].re);
        square_s1[tap][3] <= SQUARE_W'(in_coef[FILTER_XY][tap].im)
            * SQUARE_W'(in_coef[FILTER_XY][tap].im);
      end
      tag_s1 <= '{seq: in_seq, enable: in_enable};
    end
  end

  // Tap energy
  logic [TAPS-1:0][ENERGY_W-1:0] energy_s2;
  logic valid_s2;
  tag_t tag_s2;

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        energy_s2[tap] <= ENERGY_W'(square_s1[tap][0]) + ENERGY_W'(square_s1[tap][1])
            + ENERGY_W'(square_s1[tap][2]) + ENERGY_W'(square_s1[tap][3]);
      end
      tag_s2 <= tag_s1;
    end
  end

  // Weight by the distance from the centre tap
  localparam int COLUMN_ENERGY = 0;
  localparam int COLUMN_MOMENT = 1;

  logic [1:0][TAPS-1:0][WEIGHT_W-1:0] weight_s3;
  logic valid_s3;
  tag_t tag_s3;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        weight_s3[COLUMN_ENERGY][tap] <= WEIGHT_W'(energy_s2[tap]);
        weight_s3[COLUMN_MOMENT][tap] <= WEIGHT_W'($signed(
            {1'b0, energy_s2[tap]}
        )) * WEIGHT_W'(tap - CENTER_TAP);
      end
      tag_s3 <= tag_s2;
    end
  end

  // Sums over the row
  logic [1:0][SUM_W-1:0] sum;
  logic sum_valid;

  fd_eq_adder_tree #(
      .COLUMNS(2),
      .N      (TAPS),
      .IN_W   (WEIGHT_W)
  ) u_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s3),
      .in_data  (weight_s3),
      .out_valid(sum_valid),
      .out_sum  (sum)
  );

  // Tag beside the tree
  logic [TREE_LATENCY-1:0] tree_valid_q;
  tag_t [TREE_LATENCY-1:0] tree_tag_q;

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      tree_tag_q[0] <= tag_s3;
    end
    for (int stage = 1; stage < TREE_LATENCY; stage++) begin
      if (tree_valid_q[stage-1]) begin
        tree_tag_q[stage] <= tree_tag_q[stage-1];
      end
    end
  end

  // Magnitude of the moment, scaled by 16
  logic [REMAINDER_W-1:0] remainder_q[QUOTIENT_W+1];
  logic [REMAINDER_W-1:0] divisor_q[QUOTIENT_W+1];
  logic [QUOTIENT_W-1:0] quotient_q[QUOTIENT_W+1];
  logic negative_q[QUOTIENT_W+1];
  logic [QUOTIENT_W:0] step_valid_q;
  tag_t step_tag_q[QUOTIENT_W+1];

  logic signed [SUM_W-1:0] moment;
  logic [SUM_W-1:0] moment_magnitude;

  assign moment = $signed(sum[COLUMN_MOMENT]);
  assign moment_magnitude = moment[SUM_W-1] ? SUM_W'(-moment) : SUM_W'(moment);

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      remainder_q[0] <= REMAINDER_W'(moment_magnitude) << SCALE_SHIFT;
      divisor_q[0]   <= REMAINDER_W'(sum[COLUMN_ENERGY]);
      quotient_q[0]  <= '0;
      negative_q[0]  <= moment[SUM_W-1];
      step_tag_q[0]  <= tree_tag_q[TREE_LATENCY-1];
    end
  end

  // One quotient bit per stage, most significant first
  for (genvar step = 1; step <= QUOTIENT_W; step++) begin : g_step
    localparam int BIT = QUOTIENT_W - step;
    logic [REMAINDER_W-1:0] trial;

    assign trial = divisor_q[step-1] << BIT;

    always_ff @(posedge clk) begin
      if (step_valid_q[step-1]) begin
        if (remainder_q[step-1] >= trial) begin
          remainder_q[step] <= remainder_q[step-1] - trial;
          quotient_q[step]  <= quotient_q[step-1] | QUOTIENT_W'(1 << BIT);
        end else begin
          remainder_q[step] <= remainder_q[step-1];
          quotient_q[step]  <= quotient_q[step-1];
        end
        divisor_q[step]  <= divisor_q[step-1];
        negative_q[step] <= negative_q[step-1];
        step_tag_q[step] <= step_tag_q[step-1];
      end
    end
  end

  // Sign, then the enable and the empty row
  logic [OFFSET_W-1:0] raw_offset;
  logic [OFFSET_W-1:0] offset;
  logic [OFFSET_W-1:0] rounded_offset;
  logic [MIRROR_W-1:0] mirror;

  always_comb begin
    raw_offset = OFFSET_W'(quotient_q[QUOTIENT_W]);
    if (negative_q[QUOTIENT_W]) begin
      raw_offset = -raw_offset;
    end

    offset = raw_offset;
    if (!step_tag_q[QUOTIENT_W].enable || divisor_q[QUOTIENT_W] == '0) begin
      offset = '0;
    end

    // Mirror index for a Y-row reload, twice the centroid rounded to a tap
    rounded_offset = $signed(raw_offset + OFFSET_W'(MIRROR_ROUND)) >>> MIRROR_SHIFT;
    mirror = MIRROR_W'(OFFSET_W'(2 * CENTER_TAP) + rounded_offset);
    if (divisor_q[QUOTIENT_W] == '0) begin
      mirror = MIRROR_W'(2 * CENTER_TAP);
    end
  end

  logic out_valid_q;
  logic [SEQ_W-1:0] out_seq_q;
  logic [OFFSET_W-1:0] out_offset_q;
  logic [MIRROR_W-1:0] out_mirror_q;

  always_ff @(posedge clk) begin
    if (step_valid_q[QUOTIENT_W]) begin
      out_seq_q <= step_tag_q[QUOTIENT_W].seq;
      out_offset_q <= offset;
      out_mirror_q <= mirror;
    end
  end

  assign out_mirror   = out_mirror_q;
  assign out_centroid = '{valid: out_valid_q, seq: out_seq_q, offset: out_offset_q};

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      tree_valid_q <= '0;
      step_valid_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      tree_valid_q <= {tree_valid_q[TREE_LATENCY-2:0], valid_s3};
      step_valid_q <= {step_valid_q[QUOTIENT_W-1:0], sum_valid};
      out_valid_q <= step_valid_q[QUOTIENT_W];
    end
  end

endmodule
