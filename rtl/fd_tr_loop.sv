// Second-order timing loop, one update per valid input block. Block n
// compares the tone phase of block n - DELAY_TONE with the reference that
// block stored and steps the integrator and accumulator. When the
// equalizer's centroid is a symbol or more off centre, the accumulator also
// takes a whole-symbol centering step, which leaves the reference modulo half
// a symbol alone, and the step goes out with the block for the repacker.
// Small buffers addressed by block number hold the tone phases, the
// references, the stream positions and the centroids.
module fd_tr_loop
  import fd_pkg::*;
#(
    parameter int GAIN_SCALE = 0,
    localparam int PHASE_ACC_W = 32,
    localparam int SLOT_W = 5
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Tone phases
    input  logic                       phase_valid,
    input  logic         [  SEQ_W-1:0] phase_seq,
    input  logic         [PHASE_W-1:0] phase,
    // Block, input register
    input  logic                       in_valid,
    input  logic         [  SEQ_W-1:0] in_seq,
    input  tr_cfg_t                    in_cfg,
    // Centroid feedback
    input  centroid_fb_t               eq_tr_centroid,
    // Repacker drop reports
    input  logic                       drop_valid,
    input  logic         [ SLOT_W-1:0] drop_index,
    input  logic                       drop_flag,
    // Settings, seven cycles after input
    output logic                       out_valid,
    output logic                       out_sample,
    output logic         [        7:0] out_mu,
    output logic signed  [        1:0] out_step,
    output logic signed  [        1:0] out_centre_step,
    output logic signed  [       31:0] clock_offset,
    // Buffer tags for the checker
    output logic                       tone_check,
    output logic         [  SEQ_W-1:0] tone_stored_seq,
    output logic         [  SEQ_W-1:0] tone_expected_seq,
    output logic                       centroid_check,
    output logic         [  SEQ_W-1:0] centroid_stored_seq,
    output logic         [  SEQ_W-1:0] centroid_expected_seq
);

  // Local sizes
  localparam int SPB_LOG = $clog2(SPB);
  localparam int STAGES = 7;
  localparam int TONE_DEPTH = 64;
  localparam int TONE_ADDR_W = $clog2(TONE_DEPTH);
  localparam int HISTORY_DEPTH = 16;
  localparam int HISTORY_ADDR_W = $clog2(HISTORY_DEPTH);
  localparam int DROP_DEPTH = 1 << SLOT_W;
  localparam int CENTROID_DEPTH = 128;
  localparam int CENTROID_ADDR_W = $clog2(CENTROID_DEPTH);
  localparam int CENTRE_THRESHOLD = 24;
  localparam int CENTRE_THRESHOLD_ONWARD = 15;
  localparam int CENTRE_HOLD = 512;
  localparam int HOLD_W = $clog2(CENTRE_HOLD);
  localparam int AGE_W = 5;
  localparam int POSITION_W = SPB_LOG + SEQ_W;
  localparam int ERROR_W = PHASE_ACC_W + 1;
  localparam int TONE_ERROR_W = PHASE_W;
  localparam int INTEGRATOR_W = 24;
  localparam int INTEGRATOR_SHIFT = 8;
  localparam int INCREMENT_W = INTEGRATOR_W + 2;
  localparam int INTEGRATOR_SUM_W = INCREMENT_W + 1;
  localparam int PROPORTIONAL_W = 16;
  localparam int SCALED_W = ERROR_W + INTEGRATOR_SHIFT;
  localparam int SYMBOL_FRAC = 17;

  // Loop types
  typedef logic signed [ERROR_W-1:0] error_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [INTEGRATOR_W-1:0] integrator_t;
  typedef logic signed [INCREMENT_W-1:0] increment_t;
  typedef logic signed [INTEGRATOR_SUM_W-1:0] integrator_sum_t;
  typedef logic signed [PROPORTIONAL_W-1:0] proportional_t;

  // Buffer words
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic [TONE_ERROR_W-1:0] phase;
  } tone_word_t;

  typedef struct packed {
    logic [SEQ_W-1:0]  seq;
    logic signed [7:0] offset;
  } centroid_word_t;

  // Stage valids and fields
  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0][SEQ_W-1:0] seq_q;
  logic [STAGES-1:0][SEQ_W-1:0] count_q;
  logic [STAGES-1:0] tone_warm_q;
  logic [STAGES-1:0] history_warm_q;
  tr_cfg_t [STAGES-1:0] cfg_q;
  logic [SEQ_W-1:0] next_count_q;
  logic [AGE_W-1:0] age_q;

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q      <= '0;
      next_count_q <= '0;
      age_q        <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
      if (in_valid) begin
        next_count_q <= next_count_q + 1'b1;
        if (age_q != AGE_W'(HISTORY_DEPTH)) begin
          age_q <= age_q + 1'b1;
        end
      end
    end
  end

  // Block fields
  always_ff @(posedge clk) begin
    if (in_valid) begin
      seq_q[0]          <= in_seq;
      count_q[0]        <= next_count_q;
      tone_warm_q[0]    <= age_q >= AGE_W'(DELAY_TONE);
      history_warm_q[0] <= age_q == AGE_W'(HISTORY_DEPTH);
      cfg_q[0]          <= in_cfg;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (valid_q[stage-1]) begin
        seq_q[stage]          <= seq_q[stage-1];
        count_q[stage]        <= count_q[stage-1];
        tone_warm_q[stage]    <= tone_warm_q[stage-1];
        history_warm_q[stage] <= history_warm_q[stage-1];
        cfg_q[stage]          <= cfg_q[stage-1];
      end
    end
  end

  // Position and drops, n - 16
  logic position_write;
  logic [POSITION_W-1:0] position_q;
  logic [POSITION_W-1:0] position_d;
  logic [SEQ_W-1:0] position_read;
  logic [DROP_DEPTH-1:0] drop_bits_q;
  logic drop_bit_q;
  logic [SEQ_W-1:0] drops_q;
  logic [SEQ_W-1:0] drops_d;
  logic [SEQ_W-1:0] output_count_q;

  // Position buffer
  fd_ram_1r1w #(
      .WIDTH(SEQ_W),
      .DEPTH(HISTORY_DEPTH)
  ) u_position_buffer (
      .clk         (clk),
      .write_enable(position_write),
      .write_addr  (count_q[STAGES-1][HISTORY_ADDR_W-1:0]),
      .write_data  (position_d[POSITION_W-1:SPB_LOG]),
      .read_enable (in_valid),
      .read_addr   (next_count_q[HISTORY_ADDR_W-1:0]),
      .read_data   (position_read)
  );

  // Drop bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_bits_q <= '0;
      drop_bit_q  <= 1'b0;
    end else begin
      if (drop_valid) begin
        drop_bits_q[drop_index] <= drop_flag;
      end
      if (in_valid) begin
        drop_bit_q <= drop_bits_q[next_count_q[SLOT_W-1:0]-SLOT_W'(HISTORY_DEPTH)];
      end
    end
  end

  assign drops_d = drops_q + SEQ_W'(drop_bit_q);

  // Drop count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drops_q <= '0;
    end else if (valid_q[0] && history_warm_q[0]) begin
      drops_q <= drops_d;
    end
  end

  // Output count
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      output_count_q <= position_read - drops_d;
    end
  end

  // Centroid of output block o_n - DELAY_CENTROID. Up to about 17 output
  // blocks beyond o_n can be complete when block n reads, so the buffer holds
  // 128 words to keep the centroid of o_n from overwriting that of o_n - 64.
  centroid_word_t centroid_read;
  logic warm_q;
  logic warm_now;
  logic centroid_use_q;
  logic [SEQ_W-1:0] centroid_expected_seq_q2;

  // Centroid buffer
  fd_ram_1r1w #(
      .WIDTH($bits(centroid_word_t)),
      .DEPTH(CENTROID_DEPTH)
  ) u_centroid_buffer (
      .clk         (clk),
      .write_enable(eq_tr_centroid.valid),
      .write_addr  (eq_tr_centroid.seq[CENTROID_ADDR_W-1:0]),
      .write_data  ({eq_tr_centroid.seq, eq_tr_centroid.offset}),
      .read_enable (valid_q[1]),
      .read_addr   (CENTROID_ADDR_W'(output_count_q - SEQ_W'(DELAY_CENTROID))),
      .read_data   (centroid_read)
  );

  assign warm_now = warm_q || (history_warm_q[1]
      && output_count_q >= SEQ_W'(DELAY_CENTROID)
      && output_count_q < SEQ_W'(2 * DELAY_CENTROID));

  // Warm-up flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_q <= 1'b0;
    end else if (valid_q[1]) begin
      warm_q <= warm_now;
    end
  end

  // Centroid use
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      centroid_use_q           <= warm_now && cfg_q[1].centroid_enable;
      centroid_expected_seq_q2 <= output_count_q - SEQ_W'(DELAY_CENTROID);
    end
  end

  logic centroid_check_q;
  logic [SEQ_W-1:0] centroid_stored_seq_q;
  logic [SEQ_W-1:0] centroid_expected_seq_q;

  // Centering step, at most one per CENTRE_HOLD blocks. A step in the
  // direction of the last one takes the lower threshold.
  logic signed [1:0] centre_step;
  logic [HOLD_W-1:0] hold_q;
  logic signed [1:0] last_step_q;
  logic signed [7:0] threshold_down;
  logic signed [7:0] threshold_up;
  logic signed [STAGES-1:3][1:0] centre_step_q;

  assign threshold_down = (last_step_q == -2'sd1) ? 8'(CENTRE_THRESHOLD_ONWARD)
      : 8'(CENTRE_THRESHOLD);
  assign threshold_up = (last_step_q == 2'sd1) ? 8'(CENTRE_THRESHOLD_ONWARD) : 8'(CENTRE_THRESHOLD);

  always_comb begin
    centre_step = '0;
    if (centroid_use_q && cfg_q[2].loop_enable && hold_q == '0) begin
      if ($signed(centroid_read.offset) >= threshold_down) begin
        centre_step = -2'sd1;
      end else if ($signed(centroid_read.offset) <= -threshold_up) begin
        centre_step = 2'sd1;
      end
    end
  end

  // Centre register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
      last_step_q <= '0;
    end else if (valid_q[2]) begin
      if (centre_step != '0) begin
        hold_q <= HOLD_W'(CENTRE_HOLD - 1);
        last_step_q <= centre_step;
      end else if (hold_q != '0) begin
        hold_q <= hold_q - 1'b1;
      end
    end
  end

  // Centering step register
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      centre_step_q[3] <= centre_step;
    end
    for (int stage = 4; stage < STAGES; stage++) begin
      if (valid_q[stage-1]) begin
        centre_step_q[stage] <= centre_step_q[stage-1];
      end
    end
  end

  // Centroid check
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      centroid_check_q        <= centroid_use_q;
      centroid_stored_seq_q   <= centroid_read.seq;
      centroid_expected_seq_q <= centroid_expected_seq_q2;
    end
  end

  // Tone phase of block n - DELAY_TONE and the reference it stored
  tone_word_t tone_read;
  logic [TONE_ERROR_W-1:0] reference_read;
  logic reference_write;
  logic [PHASE_ACC_W-1:0] accumulator_q;

  // Tone buffer
  fd_ram_1r1w #(
      .WIDTH($bits(tone_word_t)),
      .DEPTH(TONE_DEPTH)
  ) u_tone_buffer (
      .clk         (clk),
      .write_enable(phase_valid),
      .write_addr  (phase_seq[TONE_ADDR_W-1:0]),
      .write_data  ({phase_seq, phase}),
      .read_enable (valid_q[2]),
      .read_addr   (TONE_ADDR_W'(seq_q[2] - SEQ_W'(DELAY_TONE))),
      .read_data   (tone_read)
  );

  // Reference buffer
  fd_ram_1r1w #(
      .WIDTH(TONE_ERROR_W),
      .DEPTH(HISTORY_DEPTH)
  ) u_reference_buffer (
      .clk         (clk),
      .write_enable(reference_write),
      .write_addr  (count_q[STAGES-1][HISTORY_ADDR_W-1:0]),
      .write_data  (accumulator_q[TONE_ERROR_W-1:0]),
      .read_enable (valid_q[2]),
      .read_addr   (HISTORY_ADDR_W'(count_q[2] - SEQ_W'(DELAY_TONE))),
      .read_data   (reference_read)
  );

  // Phase error
  error_t error_q;
  logic tone_check_q;
  logic [SEQ_W-1:0] tone_stored_seq_q;
  logic [SEQ_W-1:0] tone_expected_seq_q;

  logic signed [TONE_ERROR_W-1:0] tone_difference;

  // The determinant fixes the phase only modulo half a symbol, so the error
  // wraps at half a symbol too and the buffers keep only the low bits.
  assign tone_difference = tone_read.phase - reference_read;

  // Error register
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      if (tone_warm_q[3]) begin
        error_q <= ERROR_W'(tone_difference);
      end else begin
        error_q <= '0;
      end
      tone_check_q        <= tone_warm_q[3];
      tone_stored_seq_q   <= tone_read.seq;
      tone_expected_seq_q <= seq_q[3] - SEQ_W'(DELAY_TONE);
    end
  end

  // Gear-shifted gains, scaled with block size
  localparam int GAIN_SHIFT_W = 6;
  logic [GAIN_SHIFT_W-1:0] kp_shift;
  logic [GAIN_SHIFT_W-1:0] ki_shift;
  scaled_t scaled_error;
  scaled_t integral_step;
  error_t proportional_step;
  increment_t integral_increment_q;
  proportional_t proportional_increment_q;

  assign kp_shift = GAIN_SHIFT_W'(cfg_q[4].track ? cfg_q[4].kp_shift_trk : cfg_q[4].kp_shift_acq)
      + GAIN_SHIFT_W'(GAIN_SCALE);
  assign ki_shift = GAIN_SHIFT_W'(cfg_q[4].track ? cfg_q[4].ki_shift_trk : cfg_q[4].ki_shift_acq)
      + GAIN_SHIFT_W'(2 * GAIN_SCALE);
  assign scaled_error = scaled_t'(error_q) <<< INTEGRATOR_SHIFT;
  assign integral_step = scaled_error >>> ki_shift;
  assign proportional_step = error_q >>> kp_shift;

  // Increment registers
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      if (integral_step > scaled_t'((1 <<< (INCREMENT_W - 1)) - 1)) begin
        integral_increment_q <= increment_t'((1 <<< (INCREMENT_W - 1)) - 1);
      end else if (integral_step < scaled_t'(-(1 <<< (INCREMENT_W - 1)))) begin
        integral_increment_q <= increment_t'(-(1 <<< (INCREMENT_W - 1)));
      end else begin
        integral_increment_q <= increment_t'(integral_step);
      end
      if (proportional_step > error_t'((1 <<< (PROPORTIONAL_W - 1)) - 1)) begin
        proportional_increment_q <= proportional_t'((1 <<< (PROPORTIONAL_W - 1)) - 1);
      end else if (proportional_step < error_t'(-(1 <<< (PROPORTIONAL_W - 1)))) begin
        proportional_increment_q <= proportional_t'(-(1 <<< (PROPORTIONAL_W - 1)));
      end else begin
        proportional_increment_q <= proportional_t'(proportional_step);
      end
    end
  end

  // Integrator and accumulator
  integrator_t integrator_q;
  integrator_sum_t integrator_sum;

  // The sum is one bit wider than the increment. A saturated increment on a full integrator
  // reaches 2^25 + 2^23 and would wrap to the opposite rail in the increment width.
  assign integrator_sum = integrator_sum_t'(integrator_q) + integrator_sum_t'(integral_increment_q);

  // Integrator and accumulator registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integrator_q  <= '0;
      accumulator_q <= '0;
    end else if (valid_q[5] && cfg_q[5].loop_enable) begin
      if (integrator_sum > integrator_sum_t'((1 <<< (INTEGRATOR_W - 1)) - 1)) begin
        integrator_q <= integrator_t'((1 <<< (INTEGRATOR_W - 1)) - 1);
      end else if (integrator_sum < integrator_sum_t'(-(1 <<< (INTEGRATOR_W - 1)))) begin
        integrator_q <= integrator_t'(-(1 <<< (INTEGRATOR_W - 1)));
      end else begin
        integrator_q <= integrator_t'(integrator_sum);
      end
      accumulator_q <= accumulator_q + PHASE_ACC_W'(integrator_q >>> INTEGRATOR_SHIFT)
          + PHASE_ACC_W'(proportional_increment_q)
          + (PHASE_ACC_W'($signed(
          centre_step_q[STAGES-2]
      )) <<< SYMBOL_FRAC);
    end else if (valid_q[5]) begin
      // A stopped loop drops its clock estimate, so that it starts again from zero once the tone
      // can be trusted. The tone of a block whose dispersion is not compensated yet is noise.
      integrator_q <= '0;
    end
  end

  // Interpolator settings and stream position
  logic [1:0] last_whole_q;
  logic [1:0] whole_step;

  // Less the centering step, which the repacker applies, the step is -1, 0
  // or 1, so the low two bits of the whole part are enough
  assign whole_step = accumulator_q[SYMBOL_FRAC+1:SYMBOL_FRAC] - last_whole_q
      - centre_step_q[STAGES-1];
  assign position_write = valid_q[STAGES-1];
  assign position_d = position_q + POSITION_W'(SPB) + POSITION_W'($signed(
      whole_step
  ) * 2) + POSITION_W'($signed(
      centre_step_q[STAGES-1]
  ) * 2);
  assign reference_write = valid_q[STAGES-1];

  // Whole step register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_whole_q <= '0;
      position_q   <= '0;
    end else if (valid_q[STAGES-1]) begin
      last_whole_q <= accumulator_q[SYMBOL_FRAC+1:SYMBOL_FRAC];
      position_q   <= position_d;
    end
  end

  // Output assignments
  assign out_valid             = valid_q[STAGES-1];
  assign out_sample            = accumulator_q[SYMBOL_FRAC-1];
  assign out_mu                = accumulator_q[SYMBOL_FRAC-2-:8];
  assign out_step              = $signed(whole_step[1:0]);
  assign out_centre_step       = $signed(centre_step_q[STAGES-1]);
  assign clock_offset          = 32'(integrator_q);

  // Checker outputs
  assign tone_check            = valid_q[4] && tone_check_q;
  assign tone_stored_seq       = tone_stored_seq_q;
  assign tone_expected_seq     = tone_expected_seq_q;
  assign centroid_check        = valid_q[3] && centroid_check_q;
  assign centroid_stored_seq   = centroid_stored_seq_q;
  assign centroid_expected_seq = centroid_expected_seq_q;

endmodule
