// Pipelined adder trees, one per column, registered after every second level
// and after the last. Every level widens its sums by one bit, with the sign or
// a zero as SIGNED says, so the sum is exact.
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

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int NODE_W = IN_W + level;
    localparam int NODES = node_count(level);

    logic [COLUMNS-1:0][NODES-1:0][NODE_W-1:0] node;
    logic valid;

    // Tree inputs
    if (level == 0) begin : g_input
      assign node  = in_data;
      assign valid = in_valid;
    end else begin : g_add
      localparam int PREVIOUS_NODES = node_count(level - 1);
      logic [COLUMNS-1:0][PREVIOUS_NODES-1:0][NODE_W-1:0] extended;
      logic [COLUMNS-1:0][NODES-1:0][NODE_W-1:0] sum;

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        // Sign or zero extension
        for (genvar i = 0; i < PREVIOUS_NODES; i++) begin : g_extend
          assign extended[column][i] = {
            SIGNED && g_level[level-1].node[column][i][NODE_W-2], g_level[level-1].node[column][i]
          };
        end

        // Pair sums, an odd node passes
        for (genvar i = 0; i < NODES; i++) begin : g_node
          if (2 * i + 1 < PREVIOUS_NODES) begin : g_pair
            assign sum[column][i] = extended[column][2*i] + extended[column][2*i+1];
          end else begin : g_single
            assign sum[column][i] = extended[column][2*i];
          end
        end
      end

      // Register every second level and the last
      if (level % 2 == 0 || level == LEVELS) begin : g_register
        logic [COLUMNS-1:0][NODES-1:0][NODE_W-1:0] node_q;
        logic valid_q;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            valid_q <= 1'b0;
          end else begin
            valid_q <= g_level[level-1].valid;
          end
        end

        always_ff @(posedge clk) begin
          if (g_level[level-1].valid) begin
            node_q <= sum;
          end
        end

        assign node  = node_q;
        assign valid = valid_q;
      end else begin : g_pass
        assign node  = sum;
        assign valid = g_level[level-1].valid;
      end
    end
  end

  // Column sums
  assign out_valid = g_level[LEVELS].valid;
  for (genvar column = 0; column < COLUMNS; column++) begin : g_out
    assign out_sum[column] = g_level[LEVELS].node[column];
  end

endmodule
