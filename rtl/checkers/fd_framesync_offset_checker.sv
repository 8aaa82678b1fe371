// Frame synchronizer offset stage valids after reset
module fd_framesync_offset_checker (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] stage_valid
);

  // History
  logic [3:0] stage_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= stage_valid[3:0];
    end
  end

  // This runs from the first edge after rst_n rises, because a stage flop
  // that leaves reset set shows only in that cycle.
  stage_valid_follows :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid[4:1] == stage_valid_q);

endmodule

// Checker binding
bind fd_framesync_offset fd_framesync_offset_checker u_offset_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .stage_valid({valid_q6, valid_q5, valid_q4, valid_q3, valid_q2})
);
