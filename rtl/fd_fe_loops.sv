// DC, gain and projection loops of the front end. The sums of every block are
// written to a small buffer addressed by seq, and block m reads the sums of
// block m - FE_LOOP_DELAY to step its state once.
module fd_fe_loops
  import fd_pkg::*;
#(
    localparam int FREE_W = 14,
    localparam int DC_W   = 21,
    localparam int GAIN_W = 16,
    localparam int RHO_W  = 16,
    localparam int ADDR_W = 4
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    // Buffer read at acceptance
    input  logic                                               read_valid,
    input  logic          [ADDR_W-1:0]                         read_addr,
    // Input register configuration
    input  logic                                               first_valid,
    input  logic          [       3:0]                         first_dc_shift,
    input  logic          [       3:0]                         first_orth_shift,
    input  logic          [      23:0]                         first_power_target,
    // Second register configuration
    input  logic                                               second_warm,
    input  logic                                               second_dc_enable,
    input  logic                                               second_gain_enable,
    input  logic                                               second_orth_enable,
    input  logic          [       3:0]                         second_gain_shift,
    // DC-free samples
    input  logic                                               free_valid,
    input  logic          [ SEQ_W-1:0]                         free_seq,
    input  logic          [       3:0][   SPB-1:0][FREE_W-1:0] free_samples,
    // Output samples
    input  logic                                               out_valid,
    input  sample_block_t                                      out_block,
    // State in deskew sum register
    output logic          [       3:0][  DC_W-1:0]             dc,
    output logic          [       3:0][GAIN_W-1:0]             gain,
    output logic          [       1:0][ RHO_W-1:0]             rho,
    // Buffer tags for checker
    output logic                                               write_valid,
    output logic                                               write_offset_valid,
    output logic          [ SEQ_W-1:0]                         read_stored_seq,
    output logic                                               free_sum_check,
    output logic          [ SEQ_W-1:0]                         free_sum_seq
);

  // Local sizes
  localparam int TRIBUTARIES = 4;
  localparam int POLS = 2;
  localparam int SPB_LOG = $clog2(SPB);
  localparam int DEPTH = 1 << ADDR_W;
  localparam int DC_FRAC = 8;
  localparam int RHO_NORM = 4;
  localparam int GAIN_CLASSES = 8;
  localparam int SQUARE_W = 2 * DATA_W;
  localparam int FREE_SUM_W = FREE_W + SPB_LOG;
  localparam int POWER_SUM_W = SQUARE_W + SPB_LOG;
  localparam int FREE_STAGES = adder_tree_latency(SPB);
  // The free sums are ready this many cycles before the power sums.
  localparam int ALIGN = 5;
  localparam int SCALED_W = FREE_SUM_W + DC_FRAC + 1;
  localparam int DC_DELTA_W = SCALED_W;
  localparam int RHO_DELTA_W = POWER_SUM_W + 1;
  localparam int ERROR_W = 26;
  localparam int SHIFT_W = 5;
  localparam int TARGET_W = 24;
  localparam int GAIN_MAX = (1 << GAIN_W) - 1;
  localparam int GAIN_UNITY = 1 << 12;
  localparam int DC_MAX = (1 << (DC_W - 1)) - 1;
  localparam int DC_MIN = -(1 << (DC_W - 1));
  localparam int RHO_MAX = (1 << (RHO_W - 1)) - 1;
  localparam int RHO_MIN = -(1 << (RHO_W - 1));

  // Sum and state types
  typedef logic signed [FREE_SUM_W-1:0] free_sum_t;
  typedef logic signed [DC_W-1:0] dc_t;
  typedef logic signed [RHO_W-1:0] rho_t;
  typedef logic signed [DC_DELTA_W-1:0] dc_delta_t;
  typedef logic signed [RHO_DELTA_W-1:0] rho_delta_t;
  typedef logic signed [DC_DELTA_W:0] dc_next_t;
  typedef logic signed [GAIN_W+1:0] gain_next_t;
  typedef logic signed [RHO_DELTA_W:0] rho_next_t;
  typedef logic signed [POWER_SUM_W-1:0] power_sum_t;

  // Buffer word
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    free_sum_t [TRIBUTARIES-1:0] offset;
    power_sum_t [TRIBUTARIES-1:0] power;
    power_sum_t [POLS-1:0] correlation;
  } sums_t;

  // Offset sums
  logic free_sum_valid;
  logic [TRIBUTARIES-1:0][FREE_SUM_W-1:0] free_sum;
  logic [FREE_STAGES-1:0][SEQ_W-1:0] free_seq_q;

  // Offset sum tree
  fd_adder_tree #(
      .COLUMNS(TRIBUTARIES),
      .N      (SPB),
      .IN_W   (FREE_W)
  ) u_free_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_valid),
      .in_data  (free_samples),
      .out_valid(free_sum_valid),
      .out_sum  (free_sum)
  );

  // Sequence beside offset sums
  always_ff @(posedge clk) begin
    if (free_valid) begin
      free_seq_q[0] <= free_seq;
    end
    for (int stage = 1; stage < FREE_STAGES; stage++) begin
      free_seq_q[stage] <= free_seq_q[stage-1];
    end
  end

  // Offset sums wait for power sums
  logic [ALIGN-1:0] align_valid_q;
  logic [ALIGN-1:0][SEQ_W-1:0] align_seq_q;
  free_sum_t [ALIGN-1:0][TRIBUTARIES-1:0] align_sum_q;

  // Offset sum alignment valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_valid_q <= '0;
    end else begin
      align_valid_q <= {align_valid_q[ALIGN-2:0], free_sum_valid};
    end
  end

  // Offset sum alignment
  always_ff @(posedge clk) begin
    if (free_sum_valid) begin
      align_seq_q[0] <= free_seq_q[FREE_STAGES-1];
      for (int t = 0; t < TRIBUTARIES; t++) begin
        align_sum_q[0][t] <= free_sum_t'(free_sum[t]);
      end
    end
    for (int stage = 1; stage < ALIGN; stage++) begin
      if (align_valid_q[stage-1]) begin
        align_seq_q[stage] <= align_seq_q[stage-1];
        align_sum_q[stage] <= align_sum_q[stage-1];
      end
    end
  end

  // Output squares and correlations
  logic square_valid_q;
  logic [5:0][SPB-1:0][SQUARE_W-1:0] square_q;
  logic power_sum_valid;
  logic [5:0][POWER_SUM_W-1:0] power_sum;

  // Output square valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid_q <= 1'b0;
    end else begin
      square_valid_q <= out_valid;
    end
  end

  // Output squares
  always_ff @(posedge clk) begin
    if (out_valid) begin
      for (int n = 0; n < SPB; n++) begin
        square_q[0][n] <= SQUARE_W'(out_block.x[n].re) * SQUARE_W'(out_block.x[n].re);
        square_q[1][n] <= SQUARE_W'(out_block.x[n].im) * SQUARE_W'(out_block.x[n].im);
        square_q[2][n] <= SQUARE_W'(out_block.x[n].re) * SQUARE_W'(out_block.x[n].im);
        square_q[3][n] <= SQUARE_W'(out_block.y[n].re) * SQUARE_W'(out_block.y[n].re);
        square_q[4][n] <= SQUARE_W'(out_block.y[n].im) * SQUARE_W'(out_block.y[n].im);
        square_q[5][n] <= SQUARE_W'(out_block.y[n].re) * SQUARE_W'(out_block.y[n].im);
      end
    end
  end

  // Power sum tree
  fd_adder_tree #(
      .COLUMNS(6),
      .N      (SPB),
      .IN_W   (SQUARE_W)
  ) u_power_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (square_valid_q),
      .in_data  (square_q),
      .out_valid(power_sum_valid),
      .out_sum  (power_sum)
  );

  // Loop buffer, addressed by seq
  sums_t write_data;
  sums_t read_data;

  // Buffer write word
  always_comb begin
    write_data.seq = align_seq_q[ALIGN-1];
    write_data.offset = align_sum_q[ALIGN-1];
    write_data.power[0] = power_sum_t'(power_sum[0]);
    write_data.power[1] = power_sum_t'(power_sum[1]);
    write_data.power[2] = power_sum_t'(power_sum[3]);
    write_data.power[3] = power_sum_t'(power_sum[4]);
    write_data.correlation[0] = power_sum_t'(power_sum[2]);
    write_data.correlation[1] = power_sum_t'(power_sum[5]);
  end

  // Loop sum buffer
  fd_ram_1r1w #(
      .WIDTH($bits(sums_t)),
      .DEPTH(DEPTH)
  ) u_buffer (
      .clk         (clk),
      .write_enable(power_sum_valid),
      .write_addr  (write_data.seq[ADDR_W-1:0]),
      .write_data  (write_data),
      .read_enable (read_valid),
      .read_addr   (read_addr),
      .read_data   (read_data)
  );

  // Buffer tags
  assign write_valid        = power_sum_valid;
  assign write_offset_valid = align_valid_q[ALIGN-1];
  assign read_stored_seq    = read_data.seq;
  assign free_sum_check     = free_sum_valid;
  assign free_sum_seq       = free_seq_q[FREE_STAGES-1];

  // Steps from the earlier block's sums. The first register holds the DC and
  // projection steps and the power error.
  typedef logic signed [ERROR_W-1:0] error_t;

  // First step values
  dc_delta_t [TRIBUTARIES-1:0] dc_delta;
  rho_delta_t [POLS-1:0] rho_delta;
  error_t [TRIBUTARIES-1:0] power_error;

  // DC and projection steps
  always_comb begin
    int dc_shift;
    int rho_shift;
    logic signed [SCALED_W-1:0] scaled;

    dc_shift  = SPB_LOG + int'(first_dc_shift);
    rho_shift = SPB_LOG + RHO_NORM + int'(first_orth_shift);

    for (int t = 0; t < TRIBUTARIES; t++) begin
      scaled = SCALED_W'(read_data.offset[t]) <<< DC_FRAC;
      dc_delta[t] = DC_DELTA_W'((scaled + (SCALED_W'(1) <<< (dc_shift - 1))) >>> dc_shift);
      power_error[t] = ERROR_W'(read_data.power[t] >>> SPB_LOG) - ERROR_W'(first_power_target);
    end

    for (int p = 0; p < POLS; p++) begin
      rho_delta[p] = RHO_DELTA_W'((RHO_DELTA_W'(read_data.correlation[p])
          + (RHO_DELTA_W'(1) <<< (rho_shift - 1))) >>> rho_shift);
    end
  end

  // Second register
  logic second_valid_q;
  dc_delta_t [TRIBUTARIES-1:0] dc_delta_q2;
  rho_delta_t [POLS-1:0] rho_delta_q2;
  error_t [TRIBUTARIES-1:0] power_error_q;
  logic [TARGET_W-1:0] power_target_q;

  // Second register valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_valid_q <= 1'b0;
    end else begin
      second_valid_q <= first_valid;
    end
  end

  // Second register data
  always_ff @(posedge clk) begin
    if (first_valid) begin
      dc_delta_q2 <= dc_delta;
      rho_delta_q2 <= rho_delta;
      power_error_q <= power_error;
      power_target_q <= first_power_target;
    end
  end

  // Gain class from power error
  logic [TRIBUTARIES-1:0] gain_hold;
  logic [TRIBUTARIES-1:0] gain_down;
  logic [TRIBUTARIES-1:0][SHIFT_W-1:0] gain_step_shift;

  // Power error class
  always_comb begin
    error_t magnitude;
    error_t target;
    logic [GAIN_CLASSES-1:0] reached;
    int gain_class;

    target = ERROR_W'(power_target_q);
    for (int t = 0; t < TRIBUTARIES; t++) begin
      magnitude = (power_error_q[t] < 0) ? -power_error_q[t] : power_error_q[t];
      for (int k = 0; k < GAIN_CLASSES; k++) begin
        reached[k] = magnitude >= (target >>> k);
      end
      gain_class = 0;
      for (int k = GAIN_CLASSES - 1; k >= 0; k--) begin
        if (reached[k]) begin
          gain_class = k;
        end
      end
      gain_hold[t] = (power_error_q[t] == 0) || !reached[GAIN_CLASSES-1];
      gain_down[t] = power_error_q[t] > 0;
      gain_step_shift[t] = SHIFT_W'(int'(second_gain_shift) + gain_class);
    end
  end

  // Step register
  logic step_valid_q;
  logic step_warm_q;
  logic dc_enable_q;
  logic gain_enable_q;
  logic orth_enable_q;
  dc_delta_t [TRIBUTARIES-1:0] dc_delta_q;
  rho_delta_t [POLS-1:0] rho_delta_q;
  logic [TRIBUTARIES-1:0] gain_hold_q;
  logic [TRIBUTARIES-1:0] gain_down_q;
  logic [TRIBUTARIES-1:0][SHIFT_W-1:0] gain_step_shift_q;

  // Step register valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= second_valid_q;
    end
  end

  // Step register data
  always_ff @(posedge clk) begin
    if (second_valid_q) begin
      step_warm_q       <= second_warm;
      dc_enable_q       <= second_dc_enable;
      gain_enable_q     <= second_gain_enable;
      orth_enable_q     <= second_orth_enable;
      dc_delta_q        <= dc_delta_q2;
      rho_delta_q       <= rho_delta_q2;
      gain_hold_q       <= gain_hold;
      gain_down_q       <= gain_down;
      gain_step_shift_q <= gain_step_shift;
    end
  end

  // State update per block
  dc_t [TRIBUTARIES-1:0] dc_q;
  logic [TRIBUTARIES-1:0][GAIN_W-1:0] gain_q;
  rho_t [POLS-1:0] rho_q;
  dc_next_t [TRIBUTARIES-1:0] dc_d;
  logic [TRIBUTARIES-1:0][GAIN_W:0] gain_step;
  gain_next_t [TRIBUTARIES-1:0] gain_d;
  rho_next_t [POLS-1:0] rho_d;

  // Gain steps
  always_comb begin
    for (int t = 0; t < TRIBUTARIES; t++) begin
      dc_d[t] = (DC_DELTA_W + 1)'(dc_q[t]) + (DC_DELTA_W + 1)'(dc_delta_q[t]);
      gain_step[t] = (GAIN_W + 1)'(gain_q[t] >> gain_step_shift_q[t]) + 1'b1;
      if (gain_down_q[t]) begin
        gain_d[t] = $signed({2'b00, gain_q[t]}) - $signed({1'b0, gain_step[t]});
      end else begin
        gain_d[t] = $signed({2'b00, gain_q[t]}) + $signed({1'b0, gain_step[t]});
      end
    end
    for (int p = 0; p < POLS; p++) begin
      rho_d[p] = (RHO_DELTA_W + 1)'(rho_q[p]) + (RHO_DELTA_W + 1)'(rho_delta_q[p]);
    end
  end

  // State registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_q   <= '0;
      gain_q <= {TRIBUTARIES{GAIN_W'(GAIN_UNITY)}};
      rho_q  <= '0;
    end else if (step_valid_q && step_warm_q) begin
      for (int t = 0; t < TRIBUTARIES; t++) begin
        if (dc_enable_q) begin
          if (dc_d[t] > (DC_DELTA_W + 1)'(DC_MAX)) begin
            dc_q[t] <= DC_W'(DC_MAX);
          end else if (dc_d[t] < (DC_DELTA_W + 1)'(DC_MIN)) begin
            dc_q[t] <= DC_W'(DC_MIN);
          end else begin
            dc_q[t] <= DC_W'(dc_d[t]);
          end
        end
        if (gain_enable_q && !gain_hold_q[t]) begin
          if (gain_d[t] < 0) begin
            gain_q[t] <= '0;
          end else if (gain_d[t] > (GAIN_W + 2)'(GAIN_MAX)) begin
            gain_q[t] <= GAIN_W'(GAIN_MAX);
          end else begin
            gain_q[t] <= GAIN_W'(gain_d[t]);
          end
        end
      end
      if (orth_enable_q) begin
        for (int p = 0; p < POLS; p++) begin
          if (rho_d[p] > (RHO_DELTA_W + 1)'(RHO_MAX)) begin
            rho_q[p] <= RHO_W'(RHO_MAX);
          end else if (rho_d[p] < (RHO_DELTA_W + 1)'(RHO_MIN)) begin
            rho_q[p] <= RHO_W'(RHO_MIN);
          end else begin
            rho_q[p] <= RHO_W'(rho_d[p]);
          end
        end
      end
    end
  end

  // State outputs
  assign dc   = dc_q;
  assign gain = gain_q;
  assign rho  = rho_q;

endmodule
