// Frequency search ranking after reset
module fd_freq_search_rank_checker (
    input logic clk,
    input logic rst_n,
    input logic valid_m3,
    input logic candidate_valid,
    input logic candidate_last,
    input logic phase_done
);

  // History
  logic valid_m3_q;
  logic last_candidate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m3_q <= 1'b0;
      last_candidate_q <= 1'b0;
    end else begin
      valid_m3_q <= valid_m3;
      last_candidate_q <= candidate_valid && candidate_last;
    end
  end

  // These run from the first edge after rst_n rises, because a flop that
  // leaves reset with the wrong value shows only in that cycle.
  candidate_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) !candidate_valid || valid_m3_q);

  phase_done_after_last_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) !phase_done || last_candidate_q);

endmodule

// Checker binding
bind fd_freq_search_rank fd_freq_search_rank_checker u_rank_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .valid_m3       (valid_m3),
    .candidate_valid(candidate_valid_q),
    .candidate_last (candidate_last_q),
    .phase_done     (phase_done_q)
);
