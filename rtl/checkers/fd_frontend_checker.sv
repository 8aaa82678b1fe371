// Front end assertions
module fd_frontend_checker
  import fd_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      adc_fe_valid,
    input logic                      armed_q,
    input logic                      marker_pending,
    input logic                      fe_cdc_valid,
    input sample_block_t             fe_cdc_block,
    input block_tag_t                fe_cdc_tag,
    input fe_status_t                fe_ctrl_status,
    input logic                      fe_ctrl_marked,
    input logic          [      3:0] deskew_valid,
    input logic          [      1:0] free_valid,
    input logic          [      1:0] correct_valid,
    input logic                      write_valid,
    input logic                      write_offset_valid,
    input logic                      read_check,
    input logic          [SEQ_W-1:0] read_seq,
    input logic          [SEQ_W-1:0] read_stored_seq,
    input logic          [SEQ_W-1:0] free_seq,
    input logic                      free_sum_check,
    input logic          [SEQ_W-1:0] free_sum_seq
);

  localparam int LATENCY = 9;
  localparam int LOOP_DELAY = 16;
  localparam int FREE_SUM_LATENCY = adder_tree_latency(SPB);
  localparam int AGE_W = 4;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // Age and expected sequence
  logic [AGE_W-1:0] age_q;
  logic [SEQ_W-1:0] seq_expected_q;

  // Age and marker tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q          <= '0;
      seq_expected_q <= '0;
    end else begin
      if (age_q != AGE_MAX) begin
        age_q <= age_q + 1'b1;
      end
      if (fe_cdc_valid) begin
        seq_expected_q <= seq_expected_q + 1'b1;
      end
    end
  end

  // Fixed latency and marker timing
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    (age_q < AGE_W'(LATENCY)) || (fe_cdc_valid == $past(
      adc_fe_valid, LATENCY
  )));

  a_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
    (age_q < AGE_W'(1)) || (fe_ctrl_marked == $past(
      adc_fe_valid && armed_q
  )));

  a_commit_follows_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
    (age_q < AGE_W'(LATENCY)) || ((fe_cdc_valid && fe_cdc_tag.commit)
        == $past(
      fe_ctrl_marked, LATENCY - 1
  )));

  a_single_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(adc_fe_valid && armed_q && marker_pending));

  // Lane pipelines stay in step
  a_deskew_valids :
  assert property (@(posedge clk) disable iff (!rst_n) deskew_valid == {4{deskew_valid[0]}});

  a_correct_valids :
  assert property (@(posedge clk) disable iff (!rst_n)
    (free_valid[1] == free_valid[0]) && (correct_valid[1] == correct_valid[0]));

  a_output_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fe_cdc_valid == correct_valid[0]);

  // Sideband and status
  a_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
    !fe_cdc_valid || (fe_cdc_tag.seq == seq_expected_q));

  a_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !fe_cdc_valid || !fe_cdc_tag.drop);

  a_status_with_block :
  assert property (@(posedge clk) disable iff (!rst_n) fe_ctrl_status.valid == fe_cdc_valid);

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) !fe_cdc_valid || !$isunknown(
      {fe_cdc_block, fe_cdc_tag, fe_ctrl_status}
  ));

  // Sums written together
  a_loop_sums_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid == write_offset_valid);

  // The seq shift beside the offset sums assumes the adder tree's latency.
  a_free_sum_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    (age_q < AGE_W'(FREE_SUM_LATENCY)) || (free_sum_check == $past(
      free_valid[0], FREE_SUM_LATENCY
  )));

  a_free_sum_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
    !free_sum_check || (free_sum_seq == $past(
      free_seq, FREE_SUM_LATENCY
  )));

  // Loop buffer holds block m - 16
  a_loop_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
    !read_check || (read_stored_seq == read_seq - SEQ_W'(LOOP_DELAY)));

endmodule

// Checker binding
bind fd_frontend fd_frontend_checker u_frontend_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .adc_fe_valid      (adc_fe_valid),
    .armed_q           (armed_q),
    .marker_pending    (marker_pending_q),
    .fe_cdc_valid      (fe_cdc_valid),
    .fe_cdc_block      (fe_cdc_block),
    .fe_cdc_tag        (fe_cdc_tag),
    .fe_ctrl_status    (fe_ctrl_status),
    .fe_ctrl_marked    (fe_ctrl_marked),
    .deskew_valid      (deskew_valid),
    .free_valid        (free_valid),
    .correct_valid     (correct_valid),
    .write_valid       (loop_write_valid),
    .write_offset_valid(loop_write_offset_valid),
    .read_check        (valid_q[0] && warm_q1),
    .read_seq          (seq_q[0]),
    .read_stored_seq   (loop_read_stored_seq),
    .free_seq          (seq_q[4]),
    .free_sum_check    (loop_free_sum_check),
    .free_sum_seq      (loop_free_sum_seq)
);
