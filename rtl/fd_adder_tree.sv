// Pipelined adder trees, one per column, registered after every second level
// and after the last, with exact sums. Each registered stage of each column is
// a module of its own, so that a wide tree synthesizes and times in pieces.
module fd_adder_tree #(
    parameter  int COLUMNS = 1,
    parameter  int N       = 16,
    parameter  int IN_W    = 16,
    parameter  bit SIGNED  = 1'b1,
    localparam int LEVELS  = $clog2(N),
    localparam int OUT_W   = IN_W + LEVELS
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // A one-input tree is a wire
    input  logic                                    clk,
    input  logic                                    rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    in_valid,
    input  logic [COLUMNS-1:0][    N-1:0][IN_W-1:0] in_data,
    output logic                                    out_valid,
    output logic [COLUMNS-1:0][OUT_W-1:0]           out_sum
);

  // Nodes per level
  function automatic int node_count(int level);
    return (N + (1 << level) - 1) >> level;
  endfunction

  // Stage valids, one register per stage
  localparam int STAGES = (LEVELS + 1) / 2;

  logic [STAGES:0] valid;

  assign valid[0] = in_valid;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_valid
    logic valid_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= valid[stage];
      end
    end

    assign valid[stage+1] = valid_q;
  end

  // Stages of two levels, the last of one when LEVELS is odd
  for (genvar column = 0; column < COLUMNS; column++) begin : g_column
    for (genvar stage = 0; stage <= STAGES; stage++) begin : g_stage
      localparam int DONE = (2 * stage < LEVELS) ? 2 * stage : LEVELS;
      localparam int NODE_W = IN_W + DONE;
      localparam int NODES = node_count(DONE);

      logic [NODES-1:0][NODE_W-1:0] node;

      if (stage == 0) begin : g_input
        assign node = in_data[column];
      end else begin : g_add
        fd_adder_tree_stage #(
            .N     (node_count(2 * stage - 2)),
            .IN_W  (IN_W + 2 * stage - 2),
            .SIGNED(SIGNED),
            .LEVELS(DONE - 2 * stage + 2)
        ) u_stage (
            .clk     (clk),
            .in_valid(valid[stage-1]),
            .in_data (g_stage[stage-1].node),
            .out_data(node)
        );
      end
    end
  end

  // Column sums
  assign out_valid = valid[STAGES];
  for (genvar column = 0; column < COLUMNS; column++) begin : g_out
    assign out_sum[column] = g_column[column].g_stage[STAGES].node;
  end

endmodule
