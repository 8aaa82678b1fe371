// Noise power of one polarization from the pilot errors of each block, as a
// leading-one position and an 8-bit mantissa for the gain tables. The mean uses
// a reciprocal table of the pilot count, so no divider is needed. The power
// update is a one-cycle loop, written as the sum of the shifted halves so that
// only one selection and one carry chain sit in it.
module fd_demapper_noise
  import fd_pkg::*;
  import fd_demapper_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic  [     LANES-1:0] in_pilot,
    input  cplx_t [     LANES-1:0] in_symbol,
    input  logic  [     LANES-1:0] in_bit_re,
    input  logic  [     LANES-1:0] in_bit_im,
    input  logic  [           3:0] in_noise_shift,
    output logic                   out_valid,
    output logic  [POSITION_W-1:0] out_position,
    output logic  [MANTISSA_W-1:0] out_mantissa
);

  // Local sizes
  localparam int SPAN = 2 * LANES;
  localparam int SPAN_LEVELS = LANE_W + 1;
  localparam int TREE_STAGES = 4;
  localparam int LEVELS_PER_STAGE = 2;
  localparam int SHIFT_STAGES = 7;
  localparam int MEAN_PRODUCT_W = ENERGY_W + RECIP_W;
  localparam int BYTES = NOISE_W / 8;
  localparam int WINDOW_W = 16;

  // Error and count types
  typedef logic signed [PILOT_ERROR_W-1:0] pilot_error_t;
  typedef logic [PILOT_COUNT_W-1:0] count_t;
  typedef logic [PILOTS_MAX:0][RECIP_W-1:0] count_table_t;

  // Count reciprocal table
  function automatic count_table_t count_table();
    count_table_t table_value;
    for (int count = 0; count <= PILOTS_MAX; count++) begin
      table_value[count] = recip_rounded(count);
    end
    return table_value;
  endfunction

  localparam count_table_t COUNT_RECIP = count_table();

  logic [NOISE_LAT-1:0] valid_q;

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[NOISE_LAT-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[NOISE_LAT-1];

  // Stage 1: pilot errors
  pilot_error_t [LANES-1:0] error_re_q1;
  pilot_error_t [LANES-1:0] error_im_q1;
  logic [3:0] shift_q[SHIFT_STAGES];

  // Pilot error register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (in_pilot[lane]) begin
          error_re_q1[lane] <= PILOT_ERROR_W'(in_symbol[lane].re)
              - (in_bit_re[lane] ? -PILOT_ERROR_W'(UNIT_QPSK) : PILOT_ERROR_W'(UNIT_QPSK));
          error_im_q1[lane] <= PILOT_ERROR_W'(in_symbol[lane].im)
              - (in_bit_im[lane] ? -PILOT_ERROR_W'(UNIT_QPSK) : PILOT_ERROR_W'(UNIT_QPSK));
        end else begin
          error_re_q1[lane] <= '0;
          error_im_q1[lane] <= '0;
        end
      end
      shift_q[0] <= in_noise_shift;
    end
  end

  // Shift pipeline
  for (genvar stage = 1; stage < SHIFT_STAGES; stage++) begin : g_shift
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        shift_q[stage] <= shift_q[stage-1];
      end
    end
  end

  // Pilot count tree
  count_t [LANES-1:0] count_q[TREE_STAGES];

  // Pilot count stages
  for (genvar stage = 0; stage < TREE_STAGES; stage++) begin : g_count
    localparam int FIRST_LEVEL = LEVELS_PER_STAGE * stage;
    count_t [LANES-1:0] summed;

    always_comb begin
      if (stage == 0) begin
        for (int lane = 0; lane < LANES; lane++) begin
          summed[lane] = count_t'(in_pilot[lane]);
        end
      end else begin
        summed = count_q[(stage>0)?stage-1 : 0];
      end
      for (int level = FIRST_LEVEL; level < FIRST_LEVEL + LEVELS_PER_STAGE; level++) begin
        if (level < LANE_W) begin
          for (int lane = 0; lane + (1 << level) < LANES; lane += 2 << level) begin
            summed[lane] = summed[lane] + summed[lane+(1<<level)];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if ((stage == 0) ? in_valid : valid_q[(stage>0)?stage-1 : 0]) begin
        count_q[stage] <= summed;
      end
    end
  end

  // Stage 5 count reciprocal
  count_t pilot_count;
  logic [1:0][RECIP_W-1:0] recip_q;
  logic [1:0] has_pilot_q;

  assign pilot_count = count_q[TREE_STAGES-1][0];

  // Reciprocal register
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      recip_q[0] <= COUNT_RECIP[pilot_count];
      has_pilot_q[0] <= pilot_count != '0;
    end
    if (valid_q[4]) begin
      recip_q[1] <= recip_q[0];
      has_pilot_q[1] <= has_pilot_q[0];
    end
  end

  // Stage 2 squares
  logic [SPAN-1:0][ENERGY_W-1:0] energy_q[TREE_STAGES+1];

  // Square register
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        energy_q[0][2*lane]   <= ENERGY_W'(LANE_ENERGY_W'(error_re_q1[lane] * error_re_q1[lane]));
        energy_q[0][2*lane+1] <= ENERGY_W'(LANE_ENERGY_W'(error_im_q1[lane] * error_im_q1[lane]));
      end
    end
  end

  // Block energy tree
  for (genvar stage = 0; stage < TREE_STAGES; stage++) begin : g_tree
    localparam int FIRST_LEVEL = LEVELS_PER_STAGE * stage;
    logic [SPAN-1:0][ENERGY_W-1:0] summed;

    // Energy stages
    always_comb begin
      summed = energy_q[stage];
      for (int level = FIRST_LEVEL; level < FIRST_LEVEL + LEVELS_PER_STAGE; level++) begin
        if (level < SPAN_LEVELS) begin
          for (int position = 0; position + (1 << level) < SPAN; position += 2 << level) begin
            summed[position] = summed[position] + summed[position+(1<<level)];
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
  logic [NOISE_W-1:0] mean_q7;
  logic [MEAN_PRODUCT_W-1:0] mean_product;
  logic has_pilot_q7;

  // Mean product
  assign mean_product = MEAN_PRODUCT_W'(energy_q[TREE_STAGES][0]) * MEAN_PRODUCT_W'(recip_q[1])
      + MEAN_PRODUCT_W'(1 << 15);

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      /* verilator lint_off WIDTHTRUNC */
      // The mean of at most 2 * 2560^2 per pilot fits 24 bits.
      mean_q7 <= NOISE_W'(mean_product >> 16);
      /* verilator lint_on WIDTHTRUNC */
      has_pilot_q7 <= has_pilot_q[1];
    end
  end

  // Stage 8 mean split
  logic [NOISE_W-1:0] mean_high_q8;
  logic [NOISE_W-1:0] mean_low_q8;
  logic [NOISE_W-1:0] low_mask_q8;
  logic [3:0] shift_q8;
  logic has_pilot_q8;
  logic [NOISE_W-1:0] low_mask;

  // Mean split
  assign low_mask = ~(NOISE_W'('1) << shift_q[SHIFT_STAGES-1]);

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      mean_high_q8 <= mean_q7 >> shift_q[SHIFT_STAGES-1];
      mean_low_q8 <= mean_q7 & low_mask;
      low_mask_q8 <= low_mask;
      shift_q8 <= shift_q[SHIFT_STAGES-1];
      has_pilot_q8 <= has_pilot_q7;
    end
  end

  // Stage 9 noise power update
  // The block reads the power after its own update. P + rshift(m - P, k) is
  // formed as P - (P >> k) + (m >> k) - borrow, where the borrow compares the
  // low k bits, because the whole difference would put a second carry chain
  // ahead of the shift inside the loop.
  logic [NOISE_W-1:0] noise_q;
  logic borrow;

  assign borrow = mean_low_q8 < (noise_q & low_mask_q8);

  // Noise power register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_q <= NOISE_RESET;
    end else if (valid_q[7] && has_pilot_q8) begin
      noise_q <= noise_q - (noise_q >> shift_q8) + mean_high_q8 - NOISE_W'(borrow);
    end
  end

  // Stage 10 coarse normalization
  logic [NOISE_W-1:0] clamped;
  logic [BYTES-1:1] byte_any;
  logic [1:0] byte_high;
  logic [NOISE_W+7:0] extended;
  logic [1:0] byte_q10;
  logic [WINDOW_W-1:0] window_q10;

  // Clamp and extend
  assign clamped  = (noise_q == '0) ? NOISE_W'(1) : noise_q;
  assign extended = {clamped, 8'h00};

  // Leading byte
  always_comb begin
    for (int index = 1; index < BYTES; index++) begin
      byte_any[index] = |clamped[8*index+:8];
    end
    byte_high = byte_any[2] ? 2'd2 : (byte_any[1] ? 2'd1 : 2'd0);
  end

  // Byte register
  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      byte_q10   <= byte_high;
      window_q10 <= extended[8*byte_high+:WINDOW_W];
    end
  end

  // Stage 11 leading one, mantissa
  logic [2:0] bit_high;
  /* verilator lint_off UNUSEDSIGNAL */
  // Top eight bits as mantissa
  logic [WINDOW_W-1:0] normalized;
  /* verilator lint_on UNUSEDSIGNAL */

  // Leading bit
  always_comb begin
    bit_high = '0;
    for (int index = 0; index < 8; index++) begin
      if (window_q10[8+index]) begin
        bit_high = 3'(index);
      end
    end
  end

  assign normalized = window_q10 << (3'd7 - bit_high);

  // Output register
  always_ff @(posedge clk) begin
    if (valid_q[9]) begin
      out_position <= {byte_q10, bit_high};
      out_mantissa <= normalized[WINDOW_W-1-:MANTISSA_W];
    end
  end

endmodule
