// Input delay of one polarization in timing recovery. Each block is extended
// by the last HISTORY samples of the block before it and held for STAGES
// valid blocks, until the loop has the interpolator settings for it.
module fd_tr_input_delay
  import fd_pkg::*;
#(
    parameter  int STAGES   = 8,
    parameter  int HISTORY  = 6,
    localparam int EXTENDED = SPB + HISTORY
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  sample_vec_t                in_samples,
    // Valids of the blocks held in the first STAGES - 1 registers
    input  logic        [  STAGES-2:0] stage_valid,
    output cplx_t       [EXTENDED-1:0] out_samples
);

  cplx_t [STAGES-1:0][EXTENDED-1:0] samples_q;
  cplx_t [HISTORY-1:0] tail_q;

  // Tail of the previous block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
    end else if (in_valid) begin
      tail_q <= in_samples[SPB-1-:HISTORY];
    end
  end

  // Delay line
  always_ff @(posedge clk) begin
    if (in_valid) begin
      samples_q[0] <= {in_samples, tail_q};
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (stage_valid[stage-1]) begin
        samples_q[stage] <= samples_q[stage-1];
      end
    end
  end

  assign out_samples = samples_q[STAGES-1];

endmodule
