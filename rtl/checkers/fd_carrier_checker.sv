// Assertions of carrier recovery
module fd_carrier_checker
  import fd_pkg::*;
  import fd_carrier_pkg::*;
#(
    parameter  int LINE_DEPTH  = 2,
    parameter  int TAG_DEPTH   = 2,
    localparam int LINE_ADDR_W = $clog2(LINE_DEPTH),
    localparam int TAG_ADDR_W  = $clog2(TAG_DEPTH),
    localparam int BACK_DEPTH  = CPR_BACK_BLOCKS + 2,
    localparam int BACK_ADDR_W = $clog2(BACK_DEPTH)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              push_valid,
    input logic          [  REF_COUNT_W-1:0] push_count,
    input logic                              pop_valid,
    input logic          [  REF_COUNT_W-1:0] pop_count,
    input logic                              pop_lock,
    input logic                              control_valid,
    input logic                              control_blind,
    input logic          [QUEUE_COUNT_W-1:0] queue_count,
    input logic                              head_last,
    input logic                              compact_valid,
    input logic          [         LANE_W:0] compact_count,
    input logic                              aligned_valid,
    input logic                              mask_valid,
    input logic                              prbs_x_valid,
    input logic                              prbs_y_valid,
    input logic                              refs_stage_3_valid,
    input logic                              refs_stage_9_valid,
    input logic                              cordic_valid,
    input logic                              line_write,
    input logic          [  LINE_ADDR_W-1:0] line_write_addr,
    input logic                              control_read,
    input logic          [  LINE_ADDR_W-1:0] control_read_addr,
    input logic                              symbol_read,
    input logic          [  LINE_ADDR_W-1:0] symbol_read_addr,
    input logic                              side_write,
    input logic          [  SIDE_ADDR_W-1:0] side_write_addr,
    input logic                              side_read,
    input logic          [  SIDE_ADDR_W-1:0] side_read_addr,
    input logic                              tag_write,
    input logic          [   TAG_ADDR_W-1:0] tag_write_addr,
    input logic                              tag_read,
    input logic          [   TAG_ADDR_W-1:0] tag_read_addr,
    input logic                              back_write,
    input logic          [  BACK_ADDR_W-1:0] back_write_addr,
    input logic                              back_read,
    input logic          [  BACK_ADDR_W-1:0] back_read_addr,
    input logic                              segment_valid,
    input segment_t      [        LANES-1:0] segment,
    input logic                              front_valid,
    input logic                              front_lock,
    input logic          [        LANES-1:0] front_ref_mask,
    input logic          [        LANES-1:0] front_blind,
    input logic                              finished_write,
    input logic                              cpr_dm_valid,
    input symbol_block_t                     cpr_dm_block,
    input block_tag_t                        cpr_dm_tag,
    input frame_tag_t                        cpr_dm_frame,
    input error_fb_t                         cpr_eq_error,
    input freq_fb_t                          cpr_foe_freq,
    input cpr_status_t                       cpr_ctrl_status
);

  localparam int SUM_W = QUEUE_COUNT_W + 2;
  localparam int WIDE_W = GAP_W + RECIP_W;

  // Queue count after update
  logic [SUM_W-1:0] next_count;

  assign next_count = SUM_W'(queue_count) - SUM_W'(pop_valid ? pop_count : '0)
      + SUM_W'(push_valid ? push_count : '0);

  // Phase queue bounds
  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(push_valid || pop_valid) || (next_count <= SUM_W'(QUEUE_DEPTH)));

  a_queue_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pop_valid || (SUM_W'(pop_count) <= SUM_W'(queue_count)));

  // A locked block finds the reference after it, or the end marker, in the
  // queue. A blind block has no reference to wait for.
  logic pop_blind_q;

  // Blind pop flag
  always_ff @(posedge clk) begin
    if (control_valid) begin
      pop_blind_q <= control_blind;
    end
  end

  a_next_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pop_valid && pop_lock && !pop_blind_q) || (SUM_W'(queue_count) > SUM_W'(pop_count)));

  // Unlocked block pops end marker
  a_end_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pop_valid && !pop_lock && (pop_count != '0)) || head_last);

  // References per block
  a_reference_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !compact_valid || (compact_count <= (LANE_W + 1)'(REFS)));

  // The lane weight d * RS[g] with d <= g fits its 17 bits.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_weight_width :
    assert property (@(posedge clk) disable iff (!rst_n)
        !segment_valid
        || ((WIDE_W'(segment[lane].gap) * WIDE_W'(segment[lane].recip)) < WIDE_W'(1 << WEIGHT_W)));
  end

  // Side pipeline latencies
  a_mask_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mask_valid == aligned_valid) && (prbs_x_valid == aligned_valid)
      && (prbs_y_valid == aligned_valid));

  logic [COMPACT_LAT-1:0] stage_3_history_q;
  logic [CORDIC_LAT-1:0] stage_9_history_q;
  logic [REFS_LAT-1:0] aligned_history_q;

  // Side pipeline histories
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_3_history_q <= '0;
      stage_9_history_q <= '0;
      aligned_history_q <= '0;
    end else begin
      stage_3_history_q <= {stage_3_history_q[COMPACT_LAT-2:0], refs_stage_3_valid};
      stage_9_history_q <= {stage_9_history_q[CORDIC_LAT-2:0], refs_stage_9_valid};
      aligned_history_q <= {aligned_history_q[REFS_LAT-2:0], aligned_valid};
    end
  end

  a_compact_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      compact_valid == stage_3_history_q[COMPACT_LAT-1]);

  a_cordic_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      cordic_valid == stage_9_history_q[CORDIC_LAT-1]);

  a_refs_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid == aligned_history_q[REFS_LAT-1]);

  // No delay line entry is overwritten before it is read. The control and
  // symbol words of a block share an address and the symbol word is read last.
  logic [LINE_DEPTH-1:0] control_unread_q;
  logic [LINE_DEPTH-1:0] symbol_unread_q;
  logic [SIDE_DEPTH-1:0] side_unread_q;

  // Line entry tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_unread_q <= '0;
      symbol_unread_q <= '0;
      side_unread_q <= '0;
    end else begin
      if (control_read) control_unread_q[control_read_addr] <= 1'b0;
      if (symbol_read) symbol_unread_q[symbol_read_addr] <= 1'b0;
      if (line_write) begin
        control_unread_q[line_write_addr] <= 1'b1;
        symbol_unread_q[line_write_addr] <= 1'b1;
      end
      if (side_read) side_unread_q[side_read_addr] <= 1'b0;
      if (side_write) side_unread_q[side_write_addr] <= 1'b1;
    end
  end

  a_line_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      !line_write || (!control_unread_q[line_write_addr] && !symbol_unread_q[line_write_addr])
      || (control_read && symbol_read && (control_read_addr == line_write_addr)
          && (symbol_read_addr == line_write_addr)));

  a_line_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!control_read || control_unread_q[control_read_addr])
      && (!symbol_read || symbol_unread_q[symbol_read_addr]));

  a_side_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      !side_write || !side_unread_q[side_write_addr]
      || (side_read && (side_read_addr == side_write_addr)));

  a_side_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      !side_read || side_unread_q[side_read_addr]);

  // Tag and correction line hold
  logic [TAG_DEPTH-1:0] tag_unread_q;
  logic [BACK_DEPTH-1:0] back_unread_q;

  // Tag entry tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_unread_q <= '0;
      back_unread_q <= '0;
    end else begin
      if (tag_read) tag_unread_q[tag_read_addr] <= 1'b0;
      if (tag_write) tag_unread_q[tag_write_addr] <= 1'b1;
      if (back_read) back_unread_q[back_read_addr] <= 1'b0;
      if (back_write) back_unread_q[back_write_addr] <= 1'b1;
    end
  end

  a_tag_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tag_write || !tag_unread_q[tag_write_addr]);

  a_tag_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tag_read || tag_unread_q[tag_read_addr]);

  a_back_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      !back_write || !back_unread_q[back_write_addr]);

  a_back_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      !back_read || back_unread_q[back_read_addr]);

  // Every symbol's next reference has been checked when the back end reads its
  // block. A lane is labelled with its stream position plus HALO_MAX, as the
  // back end labels it. For each block entering the front we keep the label of
  // the last boundary so far (a reference lane or an unlocked lane, after which
  // no symbol of an earlier lock interval waits for a reference), and a read
  // looks up the entries of the block it reads and of the finished block
  // written with it.
  localparam int HISTORY_DEPTH = 1 << $clog2(CPR_HALO_BLOCKS + CPR_BACK_BLOCKS + FRONT_LAT
                                             + OUTPUT_LAT + 8);
  localparam int HISTORY_ADDR_W = $clog2(HISTORY_DEPTH);
  localparam int HALF = 1 << (POSITION_W - 1);

  typedef struct packed {
    logic lock;
    logic boundary_seen;
    logic [POSITION_W-1:0] boundary;
  } front_entry_t;

  // Front boundary history
  front_entry_t front_history_q[HISTORY_DEPTH];
  logic [HISTORY_ADDR_W-1:0] front_count_q;
  logic [HISTORY_ADDR_W-1:0] written_count_q;
  logic [HISTORY_ADDR_W-1:0] read_count_q;
  logic boundary_seen_q;
  logic [POSITION_W-1:0] boundary_q;
  logic [POSITION_W-1:0] front_label_q;
  logic [POSITION_W-1:0] read_label_q;
  front_entry_t front_entry;

  always_comb begin
    front_entry = '{lock: front_lock, boundary_seen: boundary_seen_q, boundary: boundary_q};
    for (int lane = 0; lane < LANES; lane++) begin
      if (!front_lock || front_ref_mask[lane] || front_blind[lane]) begin
        front_entry.boundary_seen = 1'b1;
        front_entry.boundary = front_label_q + POSITION_W'(lane);
      end
    end
  end

  // History write and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_count_q <= '0;
      written_count_q <= '0;
      read_count_q <= '0;
      boundary_seen_q <= 1'b0;
      boundary_q <= '0;
      front_label_q <= POSITION_W'(HALO_MAX);
      read_label_q <= POSITION_W'(HALO_MAX);
    end else begin
      if (front_valid) begin
        front_history_q[front_count_q] <= front_entry;
        front_count_q <= front_count_q + HISTORY_ADDR_W'(1);
        boundary_seen_q <= front_entry.boundary_seen;
        boundary_q <= front_entry.boundary;
        front_label_q <= front_label_q + POSITION_W'(LANES);
      end
      if (finished_write) begin
        written_count_q <= written_count_q + HISTORY_ADDR_W'(1);
      end
      if (back_read) begin
        read_count_q <= read_count_q + HISTORY_ADDR_W'(1);
        read_label_q <= read_label_q + POSITION_W'(LANES);
      end
    end
  end

  // Read side lookups
  logic read_lock;
  logic written_boundary_seen;
  logic [POSITION_W-1:0] written_boundary;
  logic [POSITION_W-1:0] read_last_label;
  logic [POSITION_W-1:0] boundary_distance;

  assign written_boundary_seen = front_history_q[written_count_q].boundary_seen;
  assign written_boundary = front_history_q[written_count_q].boundary;
  assign read_lock = front_history_q[read_count_q].lock;
  assign read_last_label = read_label_q + POSITION_W'(LANES - 1);
  assign boundary_distance = written_boundary - read_last_label;

  a_back_next_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(back_read && read_lock)
      || (written_boundary_seen && (boundary_distance < POSITION_W'(HALF))));

  // Known outputs
  a_block_known :
  assert property (@(posedge clk) disable iff (!rst_n) !cpr_dm_valid || !$isunknown(
      {cpr_dm_block, cpr_dm_tag, cpr_dm_frame}
  ));

  a_error_known :
  assert property (@(posedge clk) disable iff (!rst_n) !cpr_eq_error.valid || !$isunknown(
      cpr_eq_error
  ));

  a_freq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !cpr_foe_freq.valid || !$isunknown(
      cpr_foe_freq
  ));

  // Slip with locked block only
  a_slip_with_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cpr_ctrl_status.slip_x || cpr_ctrl_status.slip_y) || (cpr_dm_valid && cpr_dm_frame.lock));

endmodule

// Checker binding
bind fd_carrier fd_carrier_checker #(
    .LINE_DEPTH(LINE_DEPTH),
    .TAG_DEPTH (TAG_DEPTH)
) u_fd_carrier_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .push_valid     (refs_valid),
    .push_count     (refs_count),
    .pop_valid      (pop_valid),
    .pop_count      (pop_count),
    .pop_lock       (u_phase.lock_q1),
    .control_valid  (side_valid_q[0]),
    .control_blind  (&control_blind),
    .queue_count    (queue_count),
    .head_last      (queue_head[0].last),
    .compact_valid  (u_refs.compact_valid),
    .compact_count  (u_refs.compact_count),
    .aligned_valid     (aligned_valid),
    .mask_valid        (u_frame.mask_valid),
    .prbs_x_valid      (u_frame.prbs_x_valid),
    .prbs_y_valid      (u_frame.prbs_y_valid),
    .refs_stage_3_valid(u_refs.valid_q[3]),
    .refs_stage_9_valid(u_refs.entry_valid_q[9]),
    .cordic_valid      (u_refs.cordic_valid),
    .line_write        (aligned_valid),
    .line_write_addr   (u_line.write_addr_q),
    .control_read      (u_line.control_read),
    .control_read_addr (u_line.read_addr_q),
    .symbol_read       (u_line.symbol_read),
    .symbol_read_addr  (u_line.symbol_read_addr),
    .side_write        (u_refs.entry_valid_q[8]),
    .side_write_addr   (u_refs.side_write_addr_q),
    .side_read         (u_refs.side_read),
    .side_read_addr    (u_refs.side_read_addr_q),
    .tag_write         (aligned_valid),
    .tag_write_addr    (u_tags.tag_write_addr_q),
    .tag_read          (back_read),
    .tag_read_addr     (u_tags.tag_read_addr_q),
    .back_write        (finished_write),
    .back_write_addr   (u_back.write_addr_q),
    .back_read         (back_read),
    .back_read_addr    (u_back.read_addr_q),
    .segment_valid  (segment_valid),
    .segment        (segment),
    .front_valid    (side_valid_q[FRONT_STAGE]),
    .front_lock     (front_side.lock),
    .front_ref_mask (front_side.ref_mask),
    .front_blind    (front_side.blind),
    .finished_write (finished_write),
    .cpr_dm_valid   (cpr_dm_valid),
    .cpr_dm_block   (cpr_dm_block),
    .cpr_dm_tag     (cpr_dm_tag),
    .cpr_dm_frame   (cpr_dm_frame),
    .cpr_eq_error   (cpr_eq_error),
    .cpr_foe_freq   (cpr_foe_freq),
    .cpr_ctrl_status(cpr_ctrl_status)
);
