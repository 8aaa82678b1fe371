// Tap offsets for timing recovery and the Y-row reload. Timing recovery gets
// the midpoint of the two rows' main lobes, each the largest tap energy of its
// row and its two neighbours, placed at the row's main tap; the reload's
// mirror index comes from the energy centroid of the whole X row. The main
// taps are found by compare trees beside the X-row sums, and the three
// quotients are found bit by bit, one quotient bit per stage, because the
// unit has no divider.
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
    output logic         [MIRROR_W-1:0] out_mirror,
    // Main tap of the X and the Y row
    output logic [1:0][TAP_INDEX_W-1:0] out_main_tap
);

  // Local widths
  localparam int SQUARE_W = 2 * COEF_W;
  localparam int ENERGY_W = SQUARE_W + 1;
  localparam int WEIGHT_W = ENERGY_W + 4;
  localparam int TREE_LEVELS = $clog2(TAPS);
  localparam int TREE_LATENCY = (TREE_LEVELS + 1) / 2;
  localparam int SUM_W = WEIGHT_W + TREE_LEVELS;
  localparam int JOINT_W = SUM_W + 1;
  localparam int QUOTIENT_W = 7;
  localparam int SCALE_SHIFT = 4;
  localparam int REMAINDER_W = JOINT_W + SCALE_SHIFT;
  localparam int OFFSET_W = 8;
  localparam int MIRROR_SHIFT = 3;
  localparam int MIRROR_ROUND = 1 << (MIRROR_SHIFT - 1);
  localparam int ROWS = 2;
  localparam int COMPONENTS = 4;

  // Quotient sets
  localparam int SET_LOBE_X = 0;
  localparam int SET_LOBE_Y = 1;
  localparam int SET_X = 2;
  localparam int SETS = 3;

  // Sideband type
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic enable;
  } tag_t;

  // Stage 1 squares
  logic [TAPS-1:0][ROWS-1:0][COMPONENTS-1:0][SQUARE_W-1:0] square_q1;
  logic valid_q1;
  tag_t tag_q1;

  // Squares register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        for (int row = 0; row < ROWS; row++) begin
          square_q1[tap][row][0] <= SQUARE_W'(in_coef[2*row][tap].re)
              * SQUARE_W'(in_coef[2*row][tap].re);
          square_q1[tap][row][1] <= SQUARE_W'(in_coef[2*row][tap].im)
              * SQUARE_W'(in_coef[2*row][tap].im);
          square_q1[tap][row][2] <= SQUARE_W'(in_coef[2*row+1][tap].re)
              * SQUARE_W'(in_coef[2*row+1][tap].re);
          square_q1[tap][row][3] <= SQUARE_W'(in_coef[2*row+1][tap].im)
              * SQUARE_W'(in_coef[2*row+1][tap].im);
        end
      end
      tag_q1 <= '{seq: in_seq, enable: in_enable};
    end
  end

  // Tap energy per row
  logic [TAPS-1:0][ROWS-1:0][ENERGY_W-1:0] energy_q2;
  logic valid_q2;
  tag_t tag_q2;

  // Energy register
  always_ff @(posedge clk) begin
    if (valid_q1) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        for (int row = 0; row < ROWS; row++) begin
          energy_q2[tap][row] <= ENERGY_W'(square_q1[tap][row][0])
              + ENERGY_W'(square_q1[tap][row][1]) + ENERGY_W'(square_q1[tap][row][2])
              + ENERGY_W'(square_q1[tap][row][3]);
        end
      end
      tag_q2 <= tag_q1;
    end
  end

  // Distance weights of the X row
  localparam int COLUMN_ENERGY_X = 0;
  localparam int COLUMN_MOMENT_X = 1;
  localparam int COLUMNS = 2;

  logic [COLUMNS-1:0][TAPS-1:0][WEIGHT_W-1:0] weight_q3;
  logic valid_q3;
  tag_t tag_q3;

  // Weight register
  always_ff @(posedge clk) begin
    if (valid_q2) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        weight_q3[COLUMN_ENERGY_X][tap] <= WEIGHT_W'(energy_q2[tap][0]);
        weight_q3[COLUMN_MOMENT_X][tap] <= WEIGHT_W'($signed(
            {1'b0, energy_q2[tap][0]}
        )) * WEIGHT_W'(tap - CENTER_TAP);
      end
      tag_q3 <= tag_q2;
    end
  end

  // Main lobe candidates of each row: energy, lobe sum and lobe moment of every tap
  localparam int LOBE_ENERGY_W = ENERGY_W;
  localparam int LOBE_SUM_W = LOBE_ENERGY_W + 2;
  localparam int LOBE_MOMENT_W = LOBE_ENERGY_W + 1;
  localparam int TAP_W = $clog2(TAPS);
  localparam int CANDIDATES_MID = 4;

  typedef struct packed {
    logic [LOBE_ENERGY_W-1:0] energy;
    logic [LOBE_SUM_W-1:0] lobe_sum;
    logic signed [LOBE_MOMENT_W-1:0] lobe_moment;
    logic [TAP_W-1:0] tap;
  } lobe_t;

  // Larger energy wins, the earlier tap on a tie
  function automatic lobe_t larger(lobe_t early, lobe_t late);
    return (late.energy > early.energy) ? late : early;
  endfunction

  // Row energy with an empty tap on either side
  logic [ROWS-1:0][TAPS+1:0][LOBE_ENERGY_W-1:0] row_energy;
  lobe_t [ROWS-1:0][TAPS-1:0] lobe_q3;

  always_comb begin
    row_energy = '0;
    for (int row = 0; row < ROWS; row++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        row_energy[row][tap+1] = energy_q2[tap][row];
      end
    end
  end

  // Lobe register
  always_ff @(posedge clk) begin
    if (valid_q2) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          lobe_q3[row][tap].energy <= row_energy[row][tap+1];
          lobe_q3[row][tap].lobe_sum <= LOBE_SUM_W'(row_energy[row][tap])
              + LOBE_SUM_W'(row_energy[row][tap+1]) + LOBE_SUM_W'(row_energy[row][tap+2]);
          lobe_q3[row][tap].lobe_moment <= $signed(
              LOBE_MOMENT_W'(row_energy[row][tap+2])
          ) - $signed(
              LOBE_MOMENT_W'(row_energy[row][tap])
          );
          lobe_q3[row][tap].tap <= TAP_W'(tap);
        end
      end
    end
  end

  // Main taps, two compare levels per stage beside the sum tree. The padding
  // candidate has no energy, so it never wins.
  localparam int CANDIDATES = 4 * CANDIDATES_MID;

  lobe_t [ROWS-1:0][CANDIDATES-1:0] lobe_padded;
  lobe_t [ROWS-1:0][CANDIDATES_MID-1:0] lobe_t1;
  // The winner's energy has served the compare and is not read again.
  /* verilator lint_off UNUSEDSIGNAL */
  lobe_t [ROWS-1:0] lobe_t2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TREE_LATENCY-1:0] tree_valid_q;
  tag_t [TREE_LATENCY-1:0] tree_tag_q;

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      lobe_padded[row] = {{(CANDIDATES - TAPS) {lobe_t'('0)}}, lobe_q3[row]};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q3) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int index = 0; index < CANDIDATES_MID; index++) begin
          lobe_t1[row][index] <= larger(
              larger(
                  lobe_padded[row][4*index], lobe_padded[row][4*index+1]
              ),
              larger(
                  lobe_padded[row][4*index+2], lobe_padded[row][4*index+3])
          );
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tree_valid_q[0]) begin
      for (int row = 0; row < ROWS; row++) begin
        lobe_t2[row] <= larger(larger(lobe_t1[row][0], lobe_t1[row][1]),
                               larger(lobe_t1[row][2], lobe_t1[row][3]));
      end
    end
  end

  // Sums over the taps
  logic [COLUMNS-1:0][SUM_W-1:0] sum;
  logic sum_valid;

  // Weighted sums
  fd_adder_tree #(
      .COLUMNS(COLUMNS),
      .N      (TAPS),
      .IN_W   (WEIGHT_W)
  ) u_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q3),
      .in_data  (weight_q3),
      .out_valid(sum_valid),
      .out_sum  (sum)
  );

  // Tag beside the tree
  always_ff @(posedge clk) begin
    if (valid_q3) begin
      tree_tag_q[0] <= tag_q3;
    end
    for (int stage = 1; stage < TREE_LATENCY; stage++) begin
      if (tree_valid_q[stage-1]) begin
        tree_tag_q[stage] <= tree_tag_q[stage-1];
      end
    end
  end

  // Joint sums and moments
  logic signed [SETS-1:0][JOINT_W-1:0] moment;
  logic [SETS-1:0][JOINT_W-1:0] energy;
  logic [SETS-1:0][JOINT_W-1:0] moment_magnitude;

  assign moment[SET_LOBE_X] = JOINT_W'(lobe_t2[0].lobe_moment);
  assign moment[SET_LOBE_Y] = JOINT_W'(lobe_t2[1].lobe_moment);
  assign moment[SET_X] = JOINT_W'($signed(sum[COLUMN_MOMENT_X]));
  assign energy[SET_LOBE_X] = JOINT_W'(lobe_t2[0].lobe_sum);
  assign energy[SET_LOBE_Y] = JOINT_W'(lobe_t2[1].lobe_sum);
  assign energy[SET_X] = JOINT_W'(sum[COLUMN_ENERGY_X]);

  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      moment_magnitude[set] = moment[set][JOINT_W-1] ? -moment[set] : moment[set];
    end
  end

  // Divider stages
  logic [REMAINDER_W-1:0] remainder_q[QUOTIENT_W+1][SETS];
  logic [REMAINDER_W-1:0] divisor_q[QUOTIENT_W+1][SETS];
  logic [QUOTIENT_W-1:0] quotient_q[QUOTIENT_W+1][SETS];
  logic negative_q[QUOTIENT_W+1][SETS];
  logic [QUOTIENT_W:0] step_valid_q;
  tag_t step_tag_q[QUOTIENT_W+1];
  logic [ROWS-1:0][TAP_W-1:0] main_tap_q[QUOTIENT_W+1];

  // Divider load
  always_ff @(posedge clk) begin
    if (sum_valid) begin
      for (int set = 0; set < SETS; set++) begin
        remainder_q[0][set] <= REMAINDER_W'(moment_magnitude[set]) << SCALE_SHIFT;
        divisor_q[0][set]   <= REMAINDER_W'(energy[set]);
        quotient_q[0][set]  <= '0;
        negative_q[0][set]  <= moment[set][JOINT_W-1];
      end
      step_tag_q[0] <= tree_tag_q[TREE_LATENCY-1];
      for (int row = 0; row < ROWS; row++) begin
        main_tap_q[0][row] <= lobe_t2[row].tap;
      end
    end
  end

  // One quotient bit per stage
  for (genvar step = 1; step <= QUOTIENT_W; step++) begin : g_step
    localparam int BIT = QUOTIENT_W - step;

    for (genvar set = 0; set < SETS; set++) begin : g_set
      logic [REMAINDER_W-1:0] trial;

      assign trial = divisor_q[step-1][set] << BIT;

      always_ff @(posedge clk) begin
        if (step_valid_q[step-1]) begin
          if (remainder_q[step-1][set] >= trial) begin
            remainder_q[step][set] <= remainder_q[step-1][set] - trial;
            quotient_q[step][set]  <= quotient_q[step-1][set] | QUOTIENT_W'(1 << BIT);
          end else begin
            remainder_q[step][set] <= remainder_q[step-1][set];
            quotient_q[step][set]  <= quotient_q[step-1][set];
          end
          divisor_q[step][set]  <= divisor_q[step-1][set];
          negative_q[step][set] <= negative_q[step-1][set];
        end
      end
    end

    // Divider tag pipeline
    always_ff @(posedge clk) begin
      if (step_valid_q[step-1]) begin
        step_tag_q[step] <= step_tag_q[step-1];
        main_tap_q[step] <= main_tap_q[step-1];
      end
    end
  end

  // Signs, enable, empty rows
  logic [SETS-1:0][OFFSET_W-1:0] raw_offset;
  logic [ROWS-1:0][OFFSET_W-1:0] lobe_offset;
  logic [ROWS-1:0] lobe_empty;
  logic [OFFSET_W:0] lobe_sum;
  logic [OFFSET_W-1:0] offset;
  logic [OFFSET_W-1:0] rounded_offset;
  logic [MIRROR_W-1:0] mirror;

  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      raw_offset[set] = OFFSET_W'(quotient_q[QUOTIENT_W][set]);
      if (negative_q[QUOTIENT_W][set]) begin
        raw_offset[set] = -raw_offset[set];
      end
    end

    // Midpoint of the row lobes, or the one row that has energy
    for (int row = 0; row < ROWS; row++) begin
      lobe_offset[row] = OFFSET_W'(16 * (int'(main_tap_q[QUOTIENT_W][row]) - CENTER_TAP))
          + raw_offset[SET_LOBE_X+row];
      lobe_empty[row] = divisor_q[QUOTIENT_W][SET_LOBE_X+row] == '0;
    end
    lobe_sum = {lobe_offset[0][OFFSET_W-1], lobe_offset[0]}
        + {lobe_offset[1][OFFSET_W-1], lobe_offset[1]};
    offset = OFFSET_W'($signed(lobe_sum) >>> 1);
    if (lobe_empty[0]) begin
      offset = lobe_offset[1];
    end else if (lobe_empty[1]) begin
      offset = lobe_offset[0];
    end
    if (!step_tag_q[QUOTIENT_W].enable || (lobe_empty[0] && lobe_empty[1])) begin
      offset = '0;
    end

    // Mirror index for Y-row reload
    rounded_offset = $signed(raw_offset[SET_X] + OFFSET_W'(MIRROR_ROUND)) >>> MIRROR_SHIFT;
    mirror = MIRROR_W'(OFFSET_W'(2 * CENTER_TAP) + rounded_offset);
    if (divisor_q[QUOTIENT_W][SET_X] == '0) begin
      mirror = MIRROR_W'(2 * CENTER_TAP);
    end
  end

  // Output registers
  logic out_valid_q;
  logic [SEQ_W-1:0] out_seq_q;
  logic [OFFSET_W-1:0] out_offset_q;
  logic [MIRROR_W-1:0] out_mirror_q;
  logic [ROWS-1:0][TAP_W-1:0] out_main_tap_q;

  always_ff @(posedge clk) begin
    if (step_valid_q[QUOTIENT_W]) begin
      out_seq_q <= step_tag_q[QUOTIENT_W].seq;
      out_offset_q <= offset;
      out_mirror_q <= mirror;
      out_main_tap_q <= main_tap_q[QUOTIENT_W];
    end
  end

  assign out_mirror   = out_mirror_q;
  assign out_main_tap = out_main_tap_q;
  assign out_centroid = '{valid: out_valid_q, seq: out_seq_q, offset: out_offset_q};

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
      tree_valid_q <= '0;
      step_valid_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      valid_q1 <= in_valid;
      valid_q2 <= valid_q1;
      valid_q3 <= valid_q2;
      tree_valid_q <= {tree_valid_q[TREE_LATENCY-2:0], valid_q3};
      step_valid_q <= {step_valid_q[QUOTIENT_W-1:0], sum_valid};
      out_valid_q <= step_valid_q[QUOTIENT_W];
    end
  end

endmodule
