// Raw input power of the four tributaries, the sum of the squares of every
// sample of a block, delayed to leave with the block's corrected samples.
module fd_fe_input_power
  import fd_pkg::*;
#(
    parameter  int PAD         = 2,
    localparam int TRIBUTARIES = 4,
    localparam int SQUARE_W    = 2 * ADC_W,
    localparam int POWER_N     = TRIBUTARIES * SPB,
    localparam int POWER_SUM_W = SQUARE_W + $clog2(POWER_N)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  adc_vec_t [TRIBUTARIES-1:0] in_samples,
    // Valids of the blocks the sum moves with
    input  logic     [        PAD-1:1] delay_valid,
    output logic     [POWER_SUM_W-1:0] power
);

  // Squares
  logic square_valid_q;
  logic [0:0][POWER_N-1:0][SQUARE_W-1:0] square_q;
  logic power_sum_valid;
  logic [0:0][POWER_SUM_W-1:0] power_sum;
  logic [PAD-1:0][POWER_SUM_W-1:0] power_delay_q;

  // Power square valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid_q <= 1'b0;
    end else begin
      square_valid_q <= in_valid;
    end
  end

  // Power squares
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int t = 0; t < TRIBUTARIES; t++) begin
        for (int n = 0; n < SPB; n++) begin
          square_q[0][t*SPB+n] <= SQUARE_W'(in_samples[t][n]) * SQUARE_W'(in_samples[t][n]);
        end
      end
    end
  end

  // Power sum tree
  fd_adder_tree #(
      .COLUMNS(1),
      .N      (POWER_N),
      .IN_W   (SQUARE_W)
  ) u_power_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (square_valid_q),
      .in_data  (square_q),
      .out_valid(power_sum_valid),
      .out_sum  (power_sum)
  );

  // Power delay to output
  always_ff @(posedge clk) begin
    if (power_sum_valid) begin
      power_delay_q[0] <= power_sum[0];
    end
    for (int stage = 1; stage < PAD; stage++) begin
      if (delay_valid[stage]) begin
        power_delay_q[stage] <= power_delay_q[stage-1];
      end
    end
  end

  assign power = power_delay_q[PAD-1];

endmodule
