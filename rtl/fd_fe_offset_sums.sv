// Block sums of the DC-free samples of the four tributaries, with their
// sequence numbers, held back until the power sums of the same block are
// ready for the loop buffer.
module fd_fe_offset_sums
  import fd_pkg::*;
#(
    localparam int FREE_W     = 14,
    localparam int FREE_SUM_W = FREE_W + $clog2(SPB)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // DC-free samples
    input  logic                                         free_valid,
    input  logic [SEQ_W-1:0]                             free_seq,
    input  logic [      3:0][       SPB-1:0][FREE_W-1:0] free_samples,
    // Tree output for checker
    output logic                                         tree_valid,
    output logic [SEQ_W-1:0]                             tree_seq,
    // Aligned sums
    output logic                                         sum_valid,
    output logic [SEQ_W-1:0]                             sum_seq,
    output logic [      3:0][FREE_SUM_W-1:0]             sums
);

  // Local sizes
  localparam int TRIBUTARIES = 4;
  localparam int FREE_STAGES = adder_tree_latency(SPB);
  // The free sums are ready this many cycles before the power sums.
  localparam int ALIGN = 5;

  typedef logic signed [FREE_SUM_W-1:0] free_sum_t;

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

  // Outputs
  assign tree_valid = free_sum_valid;
  assign tree_seq   = free_seq_q[FREE_STAGES-1];
  assign sum_valid  = align_valid_q[ALIGN-1];
  assign sum_seq    = align_seq_q[ALIGN-1];
  assign sums       = align_sum_q[ALIGN-1];

endmodule
