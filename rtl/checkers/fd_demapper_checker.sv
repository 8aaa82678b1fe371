// Assertions of the demapper
module fd_demapper_checker
  import fd_pkg::*;
  import fd_demapper_pkg::*;
#(
    parameter int GROUPS = 1,
    parameter int ALIGN_STAGES = 1,
    parameter int SIDE_STAGES = 1,
    parameter int SIDE_LAST = 0
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             align_input_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the stages that the lane copies follow are compared
    input logic       [ ALIGN_STAGES-1:0]                   align_stage_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [       GROUPS-1:0][ALIGN_STAGES-1:0] align_group_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the stages that the lane copies follow are compared
    input logic       [      SIDE_LAST:0]                   side_pipe_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [       GROUPS-1:0][ SIDE_STAGES-1:0] side_group_valid,
    input logic                                             pilot_valid,
    input logic       [PILOT_COUNT_W-1:0]                   pilot_count,
    input logic       [              1:0]                   noise_valid,
    input logic                                             control_valid,
    input logic                                             line_write,
    input logic                                             control_read,
    input logic                                             line_read,
    input logic       [              7:0]                   control_depth,
    input logic       [              7:0]                   line_depth,
    input logic                                             dm_fec_valid,
    input llr_block_t                                       dm_fec_llr,
    input logic       [        LANES-1:0]                   dm_fec_lane_mask,
    input logic                                             dm_fec_frame_start,
    input logic       [       LANE_W-1:0]                   dm_fec_start_lane,
    input logic                                             dm_fec_damaged,
    input dm_status_t                                       dm_ctrl_status,
    input logic                                             mask_valid,
    input logic       [        LANES-1:0]                   mask_header,
    input logic       [        LANES-1:0]                   mask_pilot,
    input logic                                             rank_in_valid,
    input logic       [        LANES-1:0]                   rank_in_keep,
    input logic       [        LANES-1:0][      RANK_W-1:0] rank_skip,
    input logic       [       RANK_W-1:0]                   rank_count,
    input logic                                             pack_valid,
    input logic       [        LANES-1:0]                   pack_keep,
    input payload_t   [        LANES-1:0]                   pack_payload,
    input logic                                             pack_flush
);

  // Lane group valid copies
  a_align_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_group_valid == {GROUPS{align_stage_valid[ALIGN_STAGES-2:0], align_input_valid}});

  a_side_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_group_valid == {GROUPS{side_pipe_valid[SIDE_LAST-:SIDE_STAGES]}});

  // Full word or flush
  a_word_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dm_fec_valid || ((dm_fec_lane_mask != '0)
      && ((dm_fec_lane_mask & (dm_fec_lane_mask + LANES'(1))) == '0)));

  // Frame start inside word
  a_start_in_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(dm_fec_valid && dm_fec_frame_start) || dm_fec_lane_mask[dm_fec_start_lane]);

  // Frame-out on start word
  a_frame_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      dm_ctrl_status.frame_out == (dm_fec_valid && dm_fec_frame_start));

  // Single-cycle commit done
  a_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) !(dm_ctrl_status.commit_done && $past(
      dm_ctrl_status.commit_done
  )));

  // Pilot count within table
  /* verilator lint_off CMPCONST */
  // At some sizes the count width holds nothing larger, so the compare is constant.
  a_pilot_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pilot_valid || (pilot_count <= PILOT_COUNT_W'(PILOTS_MAX)));
  /* verilator lint_on CMPCONST */

  // Delay line fill, below depth
  localparam int FILL_W = 8;
  logic [FILL_W-1:0] control_fill_q;
  logic [FILL_W-1:0] line_fill_q;

  // Delay line fill counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_fill_q <= '0;
      line_fill_q <= '0;
    end else begin
      control_fill_q <= control_fill_q + FILL_W'(line_write) - FILL_W'(control_read);
      line_fill_q <= line_fill_q + FILL_W'(line_write) - FILL_W'(line_read);
    end
  end

  a_control_line_room :
  assert property (@(posedge clk) disable iff (!rst_n) control_fill_q < control_depth);

  a_symbol_line_room :
  assert property (@(posedge clk) disable iff (!rst_n) line_fill_q < line_depth);

  // Noise pipelines in step
  a_noise_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) noise_valid == {2{control_valid}});

  // Known outputs
  a_word_known :
  assert property (@(posedge clk) disable iff (!rst_n) !dm_fec_valid || !$isunknown(
      {dm_fec_lane_mask, dm_fec_frame_start, dm_fec_damaged}
  ));

  a_llr_known :
  assert property (@(posedge clk) disable iff (!rst_n) !dm_fec_valid || !$isunknown(dm_fec_llr));

  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(dm_ctrl_status));

  // Header, pilot and payload lanes partition the block
  a_header_or_pilot :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_valid |-> (mask_header & mask_pilot) == '0);

  // Payload ranks against own counts, four cycles on
  logic [LANES-1:0][RANK_W-1:0] own_skip;
  logic [RANK_W-1:0] own_count;
  logic [RANK_LAT-1:0] rank_valid_q;
  logic [RANK_LAT-1:0][LANES-1:0][RANK_W-1:0] own_skip_q;
  logic [RANK_LAT-1:0][RANK_W-1:0] own_count_q;

  always_comb begin
    own_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      own_skip[lane] = RANK_W'(lane) - own_count;
      own_count = own_count + RANK_W'(rank_in_keep[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_valid_q <= '0;
      own_skip_q   <= '0;
      own_count_q  <= '0;
    end else begin
      rank_valid_q <= {rank_valid_q[RANK_LAT-2:0], rank_in_valid};
      own_skip_q   <= {own_skip_q[RANK_LAT-2:0], own_skip};
      own_count_q  <= {own_count_q[RANK_LAT-2:0], own_count};
    end
  end

  a_rank_skip :
  assert property (@(posedge clk) disable iff (!rst_n)
      rank_valid_q[RANK_LAT-1] |-> rank_skip == own_skip_q[RANK_LAT-1]);

  a_rank_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      rank_valid_q[RANK_LAT-1] |-> rank_count == own_count_q[RANK_LAT-1]);

  // Packed symbols, the twin of the formal tracked-symbol proof. Every payload
  // symbol into the packer is kept in order, and every lane of a word out must
  // hold the next one. Blind symbols leave decoded, so only their order counts.
  localparam int QUEUE = 8 * LANES;
  localparam int QUEUE_W = $clog2(QUEUE);
  typedef logic [31:0] position_t;

  llr_symbol_t queue_x[QUEUE];
  llr_symbol_t queue_y[QUEUE];
  logic queue_blind[QUEUE];
  position_t written_q;
  position_t read_q;
  position_t written;
  position_t [PACK_LAT-1:0] written_past_q;
  logic [PACK_LAT-1:0] flush_past_q;
  position_t word_count;
  logic [LANES-1:0] lane_matches;

  always_comb begin
    written = written_q;
    for (int lane = 0; lane < LANES; lane++) begin
      written = written + position_t'(pack_valid && pack_keep[lane]);
    end
    word_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      word_count = word_count + position_t'(dm_fec_lane_mask[lane]);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      logic [QUEUE_W-1:0] slot;
      slot = QUEUE_W'(read_q + position_t'(lane));
      lane_matches[lane] = !dm_fec_lane_mask[lane] || queue_blind[slot]
          || (dm_fec_llr.x[lane] == queue_x[slot] && dm_fec_llr.y[lane] == queue_y[slot]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      read_q <= '0;
      written_past_q <= '0;
      flush_past_q <= '0;
    end else begin
      written_q <= written;
      written_past_q <= {written_past_q[PACK_LAT-2:0], written};
      flush_past_q <= {flush_past_q[PACK_LAT-2:0], pack_valid && pack_flush};
      if (dm_fec_valid) begin
        read_q <= read_q + word_count;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pack_valid) begin
      position_t slot;
      slot = written_q;
      for (int lane = 0; lane < LANES; lane++) begin
        if (pack_keep[lane]) begin
          queue_x[QUEUE_W'(slot)] <= pack_payload[lane].x;
          queue_y[QUEUE_W'(slot)] <= pack_payload[lane].y;
          queue_blind[QUEUE_W'(slot)] <= pack_payload[lane].blind;
          slot = slot + 1;
        end
      end
    end
  end

  a_pack_lanes_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) dm_fec_valid |-> lane_matches == '1);

  a_pack_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      dm_fec_valid |-> read_q + word_count <= written_past_q[PACK_LAT-1]);

  a_pack_buffer_short :
  assert property (@(posedge clk) disable iff (!rst_n)
      written_past_q[PACK_LAT-1] - (dm_fec_valid ? read_q + word_count : read_q)
      < position_t'(LANES) || !$past(
      pack_valid, PACK_LAT
  ));

  a_pack_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_past_q[PACK_LAT-1]
      |-> (dm_fec_valid ? read_q + word_count : read_q) == written_past_q[PACK_LAT-1]);

  a_pack_word_on_block :
  assert property (@(posedge clk) disable iff (!rst_n) dm_fec_valid |-> $past(
      pack_valid, PACK_LAT
  ));

  a_pack_word_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      pack_valid, PACK_LAT
  ) && written_past_q[PACK_LAT-1] - read_q >= position_t'(LANES) |-> dm_fec_valid);

  a_pack_partial_on_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      dm_fec_valid && dm_fec_lane_mask != '1 |-> flush_past_q[PACK_LAT-1]);

endmodule

// Checker binding
bind fd_demapper fd_demapper_checker #(
    .GROUPS      (fd_demapper_pkg::DM_GROUPS),
    .ALIGN_STAGES(fd_demapper_pkg::DM_MASK_LAT),
    .SIDE_STAGES (fd_demapper_pkg::DM_SIDE_STAGES),
    .SIDE_LAST   (fd_demapper_pkg::DM_SIDE_LAST)
) u_fd_demapper_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .align_input_valid (u_align.in_valid_q),
    .align_stage_valid (u_align.align_valid_q),
    .align_group_valid (u_align.align_group_valid),
    .side_pipe_valid   (u_scale.pipe_valid_q[fd_demapper_pkg::DM_SIDE_LAST:0]),
    .side_group_valid  (side_group_valid),
    .pilot_valid       (u_noise_x.valid_q[3]),
    .pilot_count       (u_noise_x.pilot_count),
    .noise_valid       (noise_valid),
    .control_valid     (u_scale.control_valid),
    .line_write        (aligned_valid),
    .control_read      (u_scale.control_read),
    .line_read         (u_scale.line_read),
    .control_depth     (8'(fd_demapper_pkg::DM_CONTROL_DEPTH)),
    .line_depth        (8'(fd_demapper_pkg::DM_LINE_DEPTH)),
    .dm_fec_valid      (dm_fec_valid),
    .dm_fec_llr        (dm_fec_llr),
    .dm_fec_lane_mask  (dm_fec_lane_mask),
    .dm_fec_frame_start(dm_fec_frame_start),
    .dm_fec_start_lane (dm_fec_start_lane),
    .dm_fec_damaged    (dm_fec_damaged),
    .dm_ctrl_status    (dm_ctrl_status),
    .mask_valid        (aligned_valid),
    .mask_header       (header),
    .mask_pilot        (pilot),
    .rank_in_valid     (u_scale.control_valid),
    .rank_in_keep      (u_scale.control_data.payload),
    .rank_skip         (u_scale.rank_skip),
    .rank_count        (u_scale.rank_count),
    .pack_valid        (llr_valid),
    .pack_keep         (u_output.llr_keep),
    .pack_payload      (u_output.packed_in),
    .pack_flush        (llr_shared.flush)
);
