// Reset synchronizer wrapper
module fd_reset_sync (
    input  logic clk,
    input  logic arst_n,
    output logic rst_n
);

  // The second stage drives the asynchronous reset of the domain, which is the
  // purpose of this wrapper.
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  // Two-flop synchronizer
  always_ff @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_n = sync_q[1];

endmodule
