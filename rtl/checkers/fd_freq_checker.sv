// Assertions of the frequency offset estimator
module fd_freq_checker
  import fd_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      eq_foe_valid,
    input logic          [SEQ_W-1:0] eq_foe_seq,
    input logic                      feedback_valid,
    input logic          [SEQ_W-1:0] feedback_seq,
    input logic                      foe_fs_valid,
    input symbol_block_t             foe_fs_block,
    input block_tag_t                foe_fs_tag,
    input nco_tag_t                  foe_fs_nco,
    input foe_status_t               foe_ctrl_status
);

  localparam int LATENCY = 9;

  logic [LATENCY-1:0] valid_delay_q;
  logic seen_q;
  logic [SEQ_W-1:0] last_seq_q;
  logic seen;
  logic [SEQ_W-1:0] last_seq;
  logic [SEQ_W-1:0] result_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_delay_q <= '0;
      seen_q <= 1'b0;
      last_seq_q <= '0;
    end else begin
      valid_delay_q <= {valid_delay_q[LATENCY-2:0], eq_foe_valid};
      seen_q <= seen;
      last_seq_q <= last_seq;
    end
  end

  // Newest input block, this cycle included
  assign seen = seen_q | eq_foe_valid;
  assign last_seq = eq_foe_valid ? eq_foe_seq : last_seq_q;
  assign result_age = last_seq - feedback_seq;

  // Fixed latency, one output block per input block
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) foe_fs_valid == valid_delay_q[LATENCY-1]);

  // A feedback result never arrives after its target block has been read
  a_feedback_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(feedback_valid && seen) || (result_age < SEQ_W'(DELAY_FREQ))
      || ((result_age == SEQ_W'(DELAY_FREQ)) && eq_foe_valid));

  // Known outputs on every valid block
  a_block_known :
  assert property (@(posedge clk) disable iff (!rst_n) !foe_fs_valid || !$isunknown(
      {foe_fs_block, foe_fs_tag, foe_fs_nco}
  ));

  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(foe_ctrl_status));

  // No frequency search in this release
  a_no_search :
  assert property (@(posedge clk) disable iff (!rst_n) !foe_ctrl_status.search_done);

endmodule

bind fd_freq fd_freq_checker u_fd_freq_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .eq_foe_valid   (eq_foe_valid),
    .eq_foe_seq     (eq_foe_tag.seq),
    .feedback_valid (cpr_foe_freq.valid),
    .feedback_seq   (cpr_foe_freq.seq),
    .foe_fs_valid   (foe_fs_valid),
    .foe_fs_block   (foe_fs_block),
    .foe_fs_tag     (foe_fs_tag),
    .foe_fs_nco     (foe_fs_nco),
    .foe_ctrl_status(foe_ctrl_status)
);
