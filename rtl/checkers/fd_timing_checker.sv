// Timing recovery assertions
module fd_timing_checker
  import fd_pkg::*;
#(
    localparam int OCCUPANCY_W = $clog2(3 * SPB + 1),
    localparam int INPUTS = SPB + 2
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
    input logic signed   [            1:0] repacker_step,
    input cplx_t         [     INPUTS-1:0] repacker_x,
    input cplx_t         [     INPUTS-1:0] repacker_y,
    input logic                            repacker_drop,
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
  assert property (@(posedge clk) disable iff (!rst_n) !loop_valid || (loop_centre_step != -2'sd2));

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

  // Repacker sample accounting, the twin of the formal count proof. Every
  // sample appended is held or accounted for by the blocks out, and a drop or
  // step owes its samples until the next block out announces it.
  localparam int DECISION_LAT = 3;
  localparam int COUNT_W = 32;
  typedef logic [COUNT_W-1:0] count_t;

  count_t spare_q;
  count_t owed_q;
  count_t spare;
  count_t adjustment;
  count_t appended;
  count_t owed;
  count_t [DECISION_LAT-1:0] appended_past_q;
  count_t [DECISION_LAT-1:0] occupancy_past_q;
  logic [DECISION_LAT:0] repacker_drop_q;
  logic marker_owed_q;
  logic [2:0] blocks_since_marker_q;

  assign appended = side_valid ? count_t'(SPB) + count_t'(2 * repacker_step) : '0;
  assign adjustment = tr_eq_valid ? (tr_eq_tag.drop ? count_t'(SPB) : '0)
      - count_t'(2 * tr_eq_centre.step) : '0;
  assign spare = spare_q - (tr_eq_valid ? count_t'(SPB) : '0) - adjustment;
  assign owed = spare - appended_past_q[0] - appended_past_q[1] - appended_past_q[2]
      - occupancy_past_q[DECISION_LAT-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_q <= '0;
      owed_q <= '0;
      appended_past_q <= '0;
      occupancy_past_q <= '0;
      repacker_drop_q <= '0;
      marker_owed_q <= 1'b0;
      blocks_since_marker_q <= '0;
    end else begin
      spare_q <= spare + appended;
      owed_q <= owed;
      appended_past_q <= {appended_past_q[DECISION_LAT-2:0], appended};
      occupancy_past_q <= {occupancy_past_q[DECISION_LAT-2:0], count_t'(occupancy)};
      repacker_drop_q <= {repacker_drop_q[DECISION_LAT-1:0], repacker_drop};
      if (side_valid && append_commit) begin
        marker_owed_q <= 1'b1;
        blocks_since_marker_q <= '0;
      end else if (tr_eq_valid && tr_eq_tag.commit) begin
        marker_owed_q <= 1'b0;
      end else if (tr_eq_valid && marker_owed_q) begin
        blocks_since_marker_q <= blocks_since_marker_q + 1'b1;
      end
    end
  end

  a_repacker_owed_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    owed == '0 || owed == count_t'(2) || owed == -count_t'(2) || owed == count_t'(SPB));

  a_repacker_owed_paid :
  assert property (@(posedge clk) disable iff (!rst_n) tr_eq_valid |-> adjustment == owed_q);

  a_repacker_block_appended :
  assert property (@(posedge clk) disable iff (!rst_n) tr_eq_valid |-> !spare[COUNT_W-1]);

  a_repacker_overflow_is_drop :
  assert property (@(posedge clk) disable iff (!rst_n) overflow == repacker_drop_q[DECISION_LAT]);

  a_repacker_marker_soon :
  assert property (@(posedge clk) disable iff (!rst_n) blocks_since_marker_q < 3'd6);

  a_repacker_marker_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    tr_eq_valid && tr_eq_tag.commit |-> marker_owed_q);

  // Repacker samples, the twin of the formal tracked-sample proof. Every
  // appended sample is kept by its stream position, and every lane out must
  // hold the sample of its position.
  localparam int RING = 8 * SPB;
  localparam int RING_W = $clog2(RING);
  typedef logic [31:0] position_t;

  cplx_t ring_x[RING];
  cplx_t ring_y[RING];
  position_t appended_total_q;
  position_t emitted_total_q;
  position_t block_start;
  logic [SPB-1:0] lane_matches;
  logic [1:0] pair_matches;

  assign block_start = emitted_total_q + (tr_eq_tag.drop ? position_t'(SPB) : '0)
      - position_t'(2 * tr_eq_centre.step);

  always_comb begin
    for (int lane = 0; lane < SPB; lane++) begin
      lane_matches[lane] = tr_eq_block.x[lane] == ring_x[RING_W'(block_start + position_t'(lane))]
          && tr_eq_block.y[lane] == ring_y[RING_W'(block_start + position_t'(lane))];
    end
    for (int lane = 0; lane < 2; lane++) begin
      pair_matches[lane] = tr_eq_centre.x[lane] == ring_x[RING_W'(block_start - position_t'(2 - lane))]
          && tr_eq_centre.y[lane] == ring_y[RING_W'(block_start - position_t'(2 - lane))];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      appended_total_q <= '0;
      emitted_total_q  <= '0;
    end else begin
      if (side_valid) begin
        appended_total_q <= appended_total_q + position_t'(SPB) + position_t'(2 * repacker_step);
      end
      if (tr_eq_valid) begin
        emitted_total_q <= block_start + position_t'(SPB);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (side_valid) begin
      for (int i = 0; i < INPUTS; i++) begin
        if (i >= 2 - 2 * int'(repacker_step)) begin
          ring_x[RING_W'(appended_total_q + position_t'(i) - position_t'(2 - 2 * int'(repacker_step)))] <=
              repacker_x[i];
          ring_y[RING_W'(appended_total_q + position_t'(i) - position_t'(2 - 2 * int'(repacker_step)))] <=
              repacker_y[i];
        end
      end
    end
  end

  a_repacker_lanes_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) tr_eq_valid |-> lane_matches == '1);

  a_repacker_removed_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    tr_eq_valid && tr_eq_centre.step == -2'sd1 |-> pair_matches == '1);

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
    .repacker_step        (side_step_q[FARROW_LAT-1]),
    .repacker_x           (farrow_x),
    .repacker_y           (farrow_y),
    .repacker_drop        (drop_flag),
    .tone_check           (tone_check),
    .tone_stored_seq      (tone_stored_seq),
    .tone_expected_seq    (tone_expected_seq),
    .centroid_check       (centroid_check),
    .centroid_stored_seq  (centroid_stored_seq),
    .centroid_expected_seq(centroid_expected_seq)
);
