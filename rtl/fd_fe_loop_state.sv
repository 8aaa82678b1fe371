// DC, gain and projection state of the front end, stepped once per block
// from the sums of an earlier block read out of the loop buffer. The steps
// take two registers before the state update.
module fd_fe_loop_state
  import fd_pkg::*;
#(
    localparam int FREE_W      = 14,
    localparam int DC_W        = 21,
    localparam int GAIN_W      = 16,
    localparam int RHO_W       = 16,
    localparam int FREE_SUM_W  = FREE_W + $clog2(SPB),
    localparam int POWER_SUM_W = 2 * DATA_W + $clog2(SPB)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Input register configuration
    input  logic                         first_valid,
    input  logic [ 3:0]                  first_dc_shift,
    input  logic [ 3:0]                  first_orth_shift,
    input  logic [23:0]                  first_power_target,
    // Second register configuration
    input  logic                         second_warm,
    input  logic                         second_dc_enable,
    input  logic                         second_gain_enable,
    input  logic                         second_orth_enable,
    input  logic [ 3:0]                  second_gain_shift,
    // Sums read from the loop buffer
    input  logic [ 3:0][ FREE_SUM_W-1:0] sum_offset,
    input  logic [ 3:0][POWER_SUM_W-1:0] sum_power,
    input  logic [ 1:0][POWER_SUM_W-1:0] sum_correlation,
    // State
    output logic [ 3:0][       DC_W-1:0] dc,
    output logic [ 3:0][     GAIN_W-1:0] gain,
    output logic [ 1:0][      RHO_W-1:0] rho
);

  // Local sizes
  localparam int TRIBUTARIES = 4;
  localparam int POLS = 2;
  localparam int SPB_LOG = $clog2(SPB);
  localparam int DC_FRAC = 8;
  localparam int RHO_NORM = 4;
  localparam int GAIN_CLASSES = 8;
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

  // State types
  typedef logic signed [DC_W-1:0] dc_t;
  typedef logic signed [RHO_W-1:0] rho_t;
  typedef logic signed [DC_DELTA_W-1:0] dc_delta_t;
  typedef logic signed [RHO_DELTA_W-1:0] rho_delta_t;
  typedef logic signed [DC_DELTA_W:0] dc_next_t;
  typedef logic signed [GAIN_W+1:0] gain_next_t;
  typedef logic signed [RHO_DELTA_W:0] rho_next_t;
  typedef logic signed [FREE_SUM_W-1:0] free_sum_t;
  typedef logic signed [POWER_SUM_W-1:0] power_sum_t;

  // Signed sums
  free_sum_t [TRIBUTARIES-1:0] offset;
  power_sum_t [TRIBUTARIES-1:0] power;
  power_sum_t [POLS-1:0] correlation;

  assign offset      = sum_offset;
  assign power       = sum_power;
  assign correlation = sum_correlation;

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
      scaled = SCALED_W'(offset[t]) <<< DC_FRAC;
      dc_delta[t] = DC_DELTA_W'((scaled + (SCALED_W'(1) <<< (dc_shift - 1))) >>> dc_shift);
      power_error[t] = ERROR_W'(power[t] >>> SPB_LOG) - ERROR_W'(first_power_target);
    end

    for (int p = 0; p < POLS; p++) begin
      rho_delta[p] = RHO_DELTA_W'((RHO_DELTA_W'(correlation[p])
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
