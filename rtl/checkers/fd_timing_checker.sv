// Timing recovery assertions
module fd_timing_checker
  import fd_pkg::*;
#(
    localparam int OCCUPANCY_W = $clog2(3 * SPB + 1)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            tr_eq_valid,
    input sample_block_t                   tr_eq_block,
    input block_tag_t                      tr_eq_tag,
    input centre_shift_t                   tr_eq_centre,
    input logic                            overflow,
    input logic                            data_valid,
    input logic                            loop_valid,
    input logic signed   [            1:0] loop_step,
    input logic signed   [            1:0] loop_centre_step,
    input logic signed   [            1:0] side_centre_step,
    input logic                            centre_pending,
    input logic                            farrow_valid,
    input logic                            side_valid,
    input logic                            input_marked,
    input logic                            input_marker_pending,
    input logic                            append_commit,
    input logic          [OCCUPANCY_W-1:0] occupancy,
    input logic                            marker_pending,
    input logic                            tone_check,
    input logic          [      SEQ_W-1:0] tone_stored_seq,
    input logic          [      SEQ_W-1:0] tone_expected_seq,
    input logic                            centroid_check,
    input logic          [      SEQ_W-1:0] centroid_stored_seq,
    input logic          [      SEQ_W-1:0] centroid_expected_seq
);

  // Expected sequence and drop
  logic [SEQ_W-1:0] seq_expected_q;
  logic drop_waiting_q;

  // Sequence and drop tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_expected_q <= '0;
      drop_waiting_q <= 1'b0;
    end else begin
      if (tr_eq_valid) begin
        seq_expected_q <= seq_expected_q + 1'b1;
      end
      if (overflow) begin
        drop_waiting_q <= 1'b1;
      end else if (tr_eq_valid) begin
        drop_waiting_q <= 1'b0;
      end
    end
  end

  // Even repacker occupancy
  a_occupancy_even :
  assert property (@(posedge clk) disable iff (!rst_n) !occupancy[0]);

  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= OCCUPANCY_W'(2 * SPB - 2));

  // Loop and sideband aligned
  a_loop_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) loop_valid == data_valid);

  a_farrow_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) farrow_valid == side_valid);

  a_whole_step :
  assert property (@(posedge clk) disable iff (!rst_n) !loop_valid || (loop_step != -2'sd2));

  // Centering steps are single symbols, one in flight, and only a removal carries samples
  a_centre_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    !loop_valid || (loop_centre_step != -2'sd2));

  a_single_centre_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(side_valid && side_centre_step != '0 && centre_pending));

  a_centre_output :
  assert property (@(posedge clk) disable iff (!rst_n)
    !tr_eq_valid || (tr_eq_centre.step != -2'sd2
      && (tr_eq_centre.step == -2'sd1 || (tr_eq_centre.x == '0 && tr_eq_centre.y == '0))));

  // Buffered feedback belongs to the block that reads it
  a_tone_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    !tone_check || (tone_stored_seq == tone_expected_seq));

  a_centroid_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    !centroid_check || (centroid_stored_seq == centroid_expected_seq));

  // Single marker
  a_single_marker_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n) !(input_marked && input_marker_pending));

  a_single_marker_repacker :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(side_valid && append_commit && marker_pending));

  // Numbering, drop and overflow
  a_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
    !tr_eq_valid || (tr_eq_tag.seq == seq_expected_q));

  a_drop_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    !tr_eq_valid || (tr_eq_tag.drop == drop_waiting_q));

  a_overflow_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) !(overflow && $past(overflow)));

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) !tr_eq_valid || !$isunknown(
      {tr_eq_block, tr_eq_tag, tr_eq_centre}
  ));

endmodule

// Checker binding
bind fd_timing fd_timing_checker u_timing_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .tr_eq_valid          (tr_eq_valid),
    .tr_eq_block          (tr_eq_block),
    .tr_eq_tag            (tr_eq_tag),
    .tr_eq_centre         (tr_eq_centre),
    .overflow             (tr_ctrl_status.overflow),
    .data_valid           (valid_q[LOOP_LAT]),
    .loop_valid           (loop_valid),
    .loop_step            (loop_step),
    .loop_centre_step     (loop_centre_step),
    .side_centre_step     (side_centre_step_q[FARROW_LAT-1]),
    .centre_pending       (centre_pending),
    .farrow_valid         (farrow_valid),
    .side_valid           (side_valid_q[FARROW_LAT-1]),
    .input_marked         (cdc_tr_valid && cdc_tr_tag.commit),
    .input_marker_pending (marker_pending_q),
    .append_commit        (append_commit),
    .occupancy            (occupancy),
    .marker_pending       (marker_pending),
    .tone_check           (tone_check),
    .tone_stored_seq      (tone_stored_seq),
    .tone_expected_seq    (tone_expected_seq),
    .centroid_check       (centroid_check),
    .centroid_stored_seq  (centroid_stored_seq),
    .centroid_expected_seq(centroid_expected_seq)
);
