// Noise power of one polarization from the pilot errors of each block, and
// the LLR gains of both configuration copies. The block mean comes from a
// reciprocal table of the pilot count, and the gain from a normalized
// reciprocal table of the noise power, so no divider is needed.
module fd_demapper_noise
  import fd_pkg::*;
  import fd_demapper_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 in_valid,
    input  logic         [LANES-1:0]             in_pilot,
    input  cplx_t        [LANES-1:0]             in_symbol,
    input  logic         [LANES-1:0]             in_bit_re,
    input  logic         [LANES-1:0]             in_bit_im,
    input  logic         [      3:0]             in_noise_shift,
    input  copy_fields_t [      1:0]             in_copy,
    output logic                                 gain_valid,
    output logic         [      1:0][GAIN_W-1:0] gain,
    output logic         [      1:0][GAIN_W+9:0] outer_gain
);

  localparam int COPIES = 2;
  localparam int TREE_STAGES = 4;
  localparam int LEVELS = $clog2(LANES);
  localparam int LEVELS_PER_STAGE = 2;
  localparam int MEAN_PRODUCT_W = ENERGY_W + RECIP_W;
  localparam int DIFF_W = NOISE_W + 1;
  localparam int POSITION_W = $clog2(NOISE_W);
  localparam int SHIFT_W = 7;
  localparam int VALUE_W = 21;
  localparam int OUTER_UNIT = 2 * UNIT_16QAM;
  localparam int TABLE_SIZE = 1 << MANTISSA_W;
  localparam int COUNT_STAGES = 6;
  localparam int SHIFT_STAGES = 7;
  localparam int COPY_STAGES = 9;

  typedef logic [TABLE_SIZE-1:0][RECIP_W-1:0] recip_table_t;
  typedef logic signed [PILOT_ERROR_W-1:0] pilot_error_t;
  typedef logic signed [SHIFT_W-1:0] shift_t;
  typedef logic [PILOTS_MAX:0][RECIP_W-1:0] count_table_t;

  function automatic recip_table_t mantissa_table();
    recip_table_t table_value;
    for (int mantissa = 0; mantissa < TABLE_SIZE; mantissa++) begin
      table_value[mantissa] = recip_rounded(mantissa);
    end
    return table_value;
  endfunction

  function automatic count_table_t count_table();
    count_table_t table_value;
    for (int count = 0; count <= PILOTS_MAX; count++) begin
      table_value[count] = recip_rounded(count);
    end
    return table_value;
  endfunction

  localparam recip_table_t MANTISSA_RECIP = mantissa_table();
  localparam count_table_t COUNT_RECIP = count_table();

  // Stage 1: pilot errors
  logic [10:0] valid_q;
  pilot_error_t [LANES-1:0] error_re_1_q;
  pilot_error_t [LANES-1:0] error_im_1_q;
  logic [PILOT_COUNT_W-1:0] count_q[COUNT_STAGES];
  logic [3:0] shift_q[SHIFT_STAGES];
  copy_fields_t [1:0] copy_q[COPY_STAGES];
  logic [PILOT_COUNT_W-1:0] count;

  always_comb begin
    count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      count = count + PILOT_COUNT_W'(in_pilot[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[9:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (in_pilot[lane]) begin
          error_re_1_q[lane] <= PILOT_ERROR_W'(in_symbol[lane].re)
              - (in_bit_re[lane] ? -PILOT_ERROR_W'(UNIT_QPSK) : PILOT_ERROR_W'(UNIT_QPSK));
          error_im_1_q[lane] <= PILOT_ERROR_W'(in_symbol[lane].im)
              - (in_bit_im[lane] ? -PILOT_ERROR_W'(UNIT_QPSK) : PILOT_ERROR_W'(UNIT_QPSK));
        end else begin
          error_re_1_q[lane] <= '0;
          error_im_1_q[lane] <= '0;
        end
      end
      count_q[0] <= count;
      shift_q[0] <= in_noise_shift;
      copy_q[0]  <= in_copy;
    end
  end

  // Sideband of the energy and gain stages
  for (genvar stage = 1; stage < COUNT_STAGES; stage++) begin : g_count
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        count_q[stage] <= count_q[stage-1];
      end
    end
  end

  for (genvar stage = 1; stage < SHIFT_STAGES; stage++) begin : g_shift
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        shift_q[stage] <= shift_q[stage-1];
      end
    end
  end

  for (genvar stage = 1; stage < COPY_STAGES; stage++) begin : g_copy
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        copy_q[stage] <= copy_q[stage-1];
      end
    end
  end

  // Stage 2: lane energies
  logic [LANES-1:0][ENERGY_W-1:0] energy_q[TREE_STAGES+1];

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        energy_q[0][lane] <= ENERGY_W'(LANE_ENERGY_W'(error_re_1_q[lane] * error_re_1_q[lane])
                                      + LANE_ENERGY_W'(error_im_1_q[lane] * error_im_1_q[lane]));
      end
    end
  end

  // Stages 3 to 6: block sum, two adder levels per stage
  for (genvar stage = 0; stage < TREE_STAGES; stage++) begin : g_tree
    localparam int FIRST_LEVEL = LEVELS_PER_STAGE * stage;
    logic [LANES-1:0][ENERGY_W-1:0] summed;

    always_comb begin
      summed = energy_q[stage];
      for (int level = FIRST_LEVEL; level < FIRST_LEVEL + LEVELS_PER_STAGE; level++) begin
        if (level < LEVELS) begin
          for (int lane = 0; lane + (1 << level) < LANES; lane += 2 << level) begin
            summed[lane] = summed[lane] + summed[lane+(1<<level)];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[stage+1]) begin
        energy_q[stage+1] <= summed;
      end
    end
  end

  // Stage 7: block mean
  logic [NOISE_W-1:0] mean_7_q;
  logic [MEAN_PRODUCT_W-1:0] mean_product;
  logic has_pilot_7_q;

  assign mean_product = MEAN_PRODUCT_W'(energy_q[TREE_STAGES][0])
      * MEAN_PRODUCT_W'(COUNT_RECIP[count_q[5]]);

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      /* verilator lint_off WIDTHTRUNC */
      // The mean of at most 2 * 2560^2 per pilot fits 24 bits
      mean_7_q <= NOISE_W'((mean_product + MEAN_PRODUCT_W'(1 << 15)) >> 16);
      /* verilator lint_on WIDTHTRUNC */
      has_pilot_7_q <= count_q[5] != '0;
    end
  end

  // Stage 8: noise power update, the block reads the power after its own update
  logic [NOISE_W-1:0] noise_q;
  logic signed [DIFF_W-1:0] difference;
  logic signed [DIFF_W-1:0] step;

  assign difference = $signed({1'b0, mean_7_q}) - $signed({1'b0, noise_q});
  assign step = difference >>> shift_q[6];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_q <= NOISE_RESET;
    end else if (valid_q[6] && has_pilot_7_q) begin
      noise_q <= NOISE_W'($signed({1'b0, noise_q}) + step);
    end
  end

  // Stage 9: leading one and mantissa
  logic [POSITION_W-1:0] position_9_q;
  logic [MANTISSA_W-1:0] mantissa_9_q;
  logic [NOISE_W-1:0] clamped;
  logic [POSITION_W-1:0] position;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the top bits form the mantissa
  logic [NOISE_W-1:0] normalized;
  /* verilator lint_on UNUSEDSIGNAL */

  assign clamped = (noise_q == '0) ? NOISE_W'(1) : noise_q;

  always_comb begin
    position = '0;
    for (int bit_index = 0; bit_index < NOISE_W; bit_index++) begin
      if (clamped[bit_index]) begin
        position = POSITION_W'(bit_index);
      end
    end
  end

  assign normalized = clamped << (NOISE_W - 1 - int'(position));

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      position_9_q <= position;
      mantissa_9_q <= normalized[NOISE_W-1-:MANTISSA_W];
    end
  end

  // Stage 10: reciprocal and exponent per copy
  logic [COPIES-1:0][VALUE_W-1:0] value_10_q;
  shift_t [COPIES-1:0] shift_10_q;

  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        if (copy_q[8][copy].format == FMT_16QAM) begin
          value_10_q[copy] <= VALUE_W'(4 * UNIT_16QAM) * VALUE_W'(MANTISSA_RECIP[mantissa_9_q]);
        end else begin
          value_10_q[copy] <= VALUE_W'(4 * UNIT_QPSK) * VALUE_W'(MANTISSA_RECIP[mantissa_9_q]);
        end
        shift_10_q[copy] <= SHIFT_W'(position_9_q) - SHIFT_W'(MANTISSA_W - 1)
            - SHIFT_W'(copy_q[8][copy].llr_shift);
      end
    end
  end

  // Stage 11: gains, a gain at or above 2^16 is clamped
  logic [COPIES-1:0][ GAIN_W-1:0] gain_11_q;
  logic [COPIES-1:0][VALUE_W-1:0] rounded;

  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      rounded[copy] = '0;
      for (int amount = 1; amount < NOISE_W; amount++) begin
        if (shift_10_q[copy] == SHIFT_W'(amount)) begin
          rounded[copy] = (value_10_q[copy] + VALUE_W'(1 << (amount - 1))) >> amount;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[9]) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        // The value is at least 4 * 229 * 257, so any left shift saturates
        if ((shift_10_q[copy] <= 0) || (rounded[copy] > VALUE_W'((1 << GAIN_W) - 1))) begin
          gain_11_q[copy] <= '1;
        end else begin
          gain_11_q[copy] <= GAIN_W'(rounded[copy]);
        end
      end
    end
  end

  assign gain_valid = valid_q[10];
  assign gain = gain_11_q;

  // Stage 12: outer level term of 16QAM
  always_ff @(posedge clk) begin
    if (valid_q[10]) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        outer_gain[copy] <= (GAIN_W + 10)'(OUTER_UNIT) * (GAIN_W + 10)'(gain_11_q[copy]);
      end
    end
  end

endmodule
