// Formal harness for the demapper's payload ranks, compaction and packing.
// The ranks are checked against the harness's own counts, and the packer
// takes those counts at once, so its proof needs no rank latency. The solver
// marks one payload symbol of its choice in bit 0 of its first X field, and
// every other symbol is 0 there. The harness counts the payload symbols ahead
// of the mark from the blocks that reach the merge stage and the lanes of
// every word out, so the mark must leave once, on exactly that lane.
module fd_demapper_pack_formal
  import fd_pkg::*;
  import fd_demapper_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic              in_lock,
    input logic [ LANES-1:0] in_keep,
    input logic              in_drop,
    input logic              mark,
    input logic [LANE_W-1:0] mark_lane
);

  localparam int COUNT_W = RANK_W + 1;
  localparam int DELAY = PACK_LAT;

  typedef logic [COUNT_W-1:0] count_t;

  // Block in, and the ranks that the harness counts itself
  logic [LANES-1:0] keep;
  logic [LANES-1:0][RANK_W-1:0] skip;
  logic [RANK_W-1:0] payload_count;
  logic last_lock_q;
  logic flush;
  payload_t [LANES-1:0] payload;

  assign keep  = in_lock ? in_keep : '0;
  assign flush = in_valid && !in_lock && last_lock_q;

  always_comb begin
    payload_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      skip[lane] = RANK_W'(lane) - payload_count;
      payload_count = payload_count + RANK_W'(keep[lane]);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_payload
    always_comb begin
      payload[lane] = '0;
      payload[lane].x[0][0] = mark && mark_lane == LANE_W'(lane);
    end
  end

  // Ranks, compared with the harness's counts when they come out
  logic [LANES-1:0][RANK_W-1:0] rank_skip;
  logic [RANK_W-1:0] rank_count;
  logic [RANK_LAT-1:0] rank_valid_q;
  logic [RANK_LAT-1:0][LANES-1:0][RANK_W-1:0] skip_q;
  logic [RANK_LAT-1:0][RANK_W-1:0] count_q;

  fd_demapper_rank u_rank (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_keep  (keep),
      .out_skip (rank_skip),
      .out_count(rank_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_valid_q <= '0;
      skip_q <= '0;
      count_q <= '0;
      last_lock_q <= 1'b0;
    end else begin
      rank_valid_q <= {rank_valid_q[RANK_LAT-2:0], in_valid};
      skip_q <= {skip_q[RANK_LAT-2:0], skip};
      count_q <= {count_q[RANK_LAT-2:0], payload_count};
      if (in_valid) begin
        last_lock_q <= in_lock;
      end
    end
  end

  logic out_valid;
  llr_block_t out_llr;
  logic [LANES-1:0] out_lane_mask;
  logic out_frame_start;
  logic [LANE_W-1:0] out_start_lane;
  logic out_damaged;
  logic out_frame_pulse;

  fd_demapper_pack dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (in_valid),
      .in_keep        (keep),
      .in_skip        (skip),
      .in_count       (payload_count),
      .in_payload     (payload),
      .in_flush       (flush),
      .in_unlocked    (!in_lock),
      .in_drop        (in_drop),
      .out_valid      (out_valid),
      .out_llr        (out_llr),
      .out_lane_mask  (out_lane_mask),
      .out_frame_start(out_frame_start),
      .out_start_lane (out_start_lane),
      .out_damaged    (out_damaged),
      .out_frame_pulse(out_frame_pulse)
  );

  // Reset in the first cycle, then blocks with one mark on a payload lane
  logic first_q = 1'b1;
  logic marked_q;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb begin
    if (first_q)
      assume (!rst_n);
      else assume (rst_n);
    if (mark) assume (in_valid && keep[mark_lane] && !marked_q);
  end

  // Own count of each block's payload and of the symbols before the mark
  count_t block_count;
  count_t mark_rank;
  always_comb begin
    block_count = '0;
    mark_rank   = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      block_count = block_count + count_t'(keep[lane]);
      if (LANE_W'(lane) < mark_lane) begin
        mark_rank = mark_rank + count_t'(keep[lane]);
      end
    end
  end

  // The same counts when the block's symbols join the buffer
  logic [DELAY-1:0] join_valid_q;
  logic [DELAY-1:0] join_flush_q;
  logic [DELAY-1:0] join_mark_q;
  count_t [DELAY-1:0] join_count_q;
  count_t [DELAY-1:0] join_rank_q;
  count_t held_q;
  count_t distance_q;
  logic tracking_q;
  count_t out_count;
  count_t joined;
  count_t distance;
  logic tracking;
  logic [LANES-1:0] lane_in_order;

  always_comb begin
    out_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      out_count = out_count + count_t'(out_lane_mask[lane]);
    end
    joined   = held_q + (join_valid_q[DELAY-1] ? join_count_q[DELAY-1] : '0);
    tracking = tracking_q || join_mark_q[DELAY-1];
    distance = join_mark_q[DELAY-1] ? held_q + join_rank_q[DELAY-1] : distance_q;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_in_order[lane] = !out_lane_mask[lane]
          || out_llr.x[lane][0][0] == (tracking && distance == count_t'(lane));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_valid_q <= '0;
      join_flush_q <= '0;
      join_mark_q <= '0;
      join_count_q <= '0;
      join_rank_q <= '0;
      held_q <= '0;
      distance_q <= '0;
      tracking_q <= 1'b0;
      marked_q <= 1'b0;
    end else begin
      join_valid_q <= {join_valid_q[DELAY-2:0], in_valid};
      join_flush_q <= {join_flush_q[DELAY-2:0], flush};
      join_mark_q  <= {join_mark_q[DELAY-2:0], mark};
      join_count_q <= {join_count_q[DELAY-2:0], block_count};
      join_rank_q  <= {join_rank_q[DELAY-2:0], mark_rank};
      if (mark) begin
        marked_q <= 1'b1;
      end
      held_q <= out_valid ? joined - out_count : joined;
      if (out_valid && tracking && distance < out_count) begin
        tracking_q <= 1'b0;
      end else begin
        tracking_q <= tracking;
        distance_q <= out_valid ? distance - out_count : distance;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !first_q) begin
      a_rank_skip : assert (!rank_valid_q[RANK_LAT-1] || rank_skip == skip_q[RANK_LAT-1]);
      a_rank_count : assert (!rank_valid_q[RANK_LAT-1] || rank_count == count_q[RANK_LAT-1]);
      a_lanes_in_order : assert (!out_valid || lane_in_order == '1);
      a_mask_from_lane_0 : assert (!out_valid || (out_lane_mask & (out_lane_mask + 1'b1)) == '0);
      a_full_word : assert (!out_valid || out_lane_mask == '1 || join_flush_q[DELAY-1]);
      a_word_when_full : assert (out_valid || joined < count_t'(LANES) || !join_valid_q[DELAY-1]);
      a_buffer_short : assert (!join_valid_q[DELAY-1] || held_q < count_t'(LANES));
      a_flush_empties :
      assert (!join_valid_q[DELAY-1] || !join_flush_q[DELAY-1] || out_valid == (joined != '0));
      a_flush_sends_all : assert (!out_valid || !join_flush_q[DELAY-1] || out_count == joined);
      a_word_on_block : assert (!out_valid || join_valid_q[DELAY-1]);
      a_no_overrun : assert (!out_valid || out_count <= joined);
    end
  end

endmodule
