// One registered stage of an adder tree column: one or two levels of pair
// sums, then a register loaded on in_valid. Every level widens its sums by one
// bit, with the sign or a zero as SIGNED says, and an odd node passes. The
// valid pipeline stays in the parent, so the stage holds data flops only.
module fd_adder_tree_stage #(
    parameter  int N      = 16,
    parameter  int IN_W   = 16,
    parameter  bit SIGNED = 1'b1,
    parameter  int LEVELS = 2,
    localparam int PAIRS  = (N + 1) / 2,
    localparam int NODES  = (LEVELS == 2) ? (PAIRS + 1) / 2 : PAIRS,
    localparam int OUT_W  = IN_W + LEVELS
) (
    input  logic                        clk,
    input  logic                        in_valid,
    input  logic [    N-1:0][ IN_W-1:0] in_data,
    output logic [NODES-1:0][OUT_W-1:0] out_data
);

  // First level
  logic [N-1:0][IN_W:0] first_extended;
  logic [PAIRS-1:0][IN_W:0] first_sum;

  for (genvar i = 0; i < N; i++) begin : g_first_extend
    assign first_extended[i] = {SIGNED && in_data[i][IN_W-1], in_data[i]};
  end

  for (genvar i = 0; i < PAIRS; i++) begin : g_first_node
    if (2 * i + 1 < N) begin : g_pair
      assign first_sum[i] = first_extended[2*i] + first_extended[2*i+1];
    end else begin : g_single
      assign first_sum[i] = first_extended[2*i];
    end
  end

  // Second level
  logic [NODES-1:0][OUT_W-1:0] sum;

  if (LEVELS == 2) begin : g_second
    logic [PAIRS-1:0][IN_W+1:0] second_extended;

    for (genvar i = 0; i < PAIRS; i++) begin : g_second_extend
      assign second_extended[i] = {SIGNED && first_sum[i][IN_W], first_sum[i]};
    end

    for (genvar i = 0; i < NODES; i++) begin : g_second_node
      if (2 * i + 1 < PAIRS) begin : g_pair
        assign sum[i] = second_extended[2*i] + second_extended[2*i+1];
      end else begin : g_single
        assign sum[i] = second_extended[2*i];
      end
    end
  end else begin : g_one_level
    assign sum = first_sum;
  end

  // Stage register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_data <= sum;
    end
  end

endmodule
