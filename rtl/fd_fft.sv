// Fully unrolled streaming FFT, one transform per cycle. The radix-2
// decimation-in-frequency stages leave the bins in bit-reversed positions, so
// the output is rewired to natural order.
module fd_fft #(
    parameter int FFT_SIZE = 64,
    parameter bit INVERSE = 1'b0,
    parameter int SHIFT = 1,
    parameter int DATA_W = 16
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  logic [FFT_SIZE-1:0][2*DATA_W-1:0] in_data,
    output logic                              out_valid,
    output logic [FFT_SIZE-1:0][2*DATA_W-1:0] out_data
);

  // Local sizes
  localparam int STAGES = $clog2(FFT_SIZE);

  // Bit reversal
  function automatic int bit_reverse(input int value);
    int reversed = 0;
    for (int position = 0; position < STAGES; position++) begin
      reversed = (reversed << 1) | ((value >> position) & 1);
    end
    return reversed;
  endfunction

  // Stage connections
  logic [STAGES:0] stage_valid;
  logic [STAGES:0][FFT_SIZE-1:0][2*DATA_W-1:0] stage_data;

  assign stage_valid[0] = in_valid;
  assign stage_data[0]  = in_data;

  // FFT stages
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    fd_fft_stage #(
        .FFT_SIZE(FFT_SIZE),
        .STAGE   (stage),
        .INVERSE (INVERSE),
        .SHIFT   (SHIFT),
        .DATA_W  (DATA_W)
    ) u_stage (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (stage_valid[stage]),
        .in_data  (stage_data[stage]),
        .out_valid(stage_valid[stage+1]),
        .out_data (stage_data[stage+1])
    );
  end

  // Natural bin order
  for (genvar bin = 0; bin < FFT_SIZE; bin++) begin : g_bin
    assign out_data[bin] = stage_data[STAGES][bit_reverse(bin)];
  end

  // Natural order output
  assign out_valid = stage_valid[STAGES];

endmodule
