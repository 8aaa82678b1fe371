// Assertions of the demapper
module fd_demapper_checker
  import fd_pkg::*;
  import fd_demapper_pkg::*;
#(
    parameter int GROUPS = 1,
    parameter int ALIGN_STAGES = 1,
    parameter int SIDE_STAGES = 1
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic       [ ALIGN_STAGES-1:0]                   align_valid,
    input logic       [       GROUPS-1:0][ALIGN_STAGES-1:0] align_group_valid,
    input logic       [  SIDE_STAGES-1:0]                   side_valid,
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
    input dm_status_t                                       dm_ctrl_status
);

  // Lane group valid copies
  a_align_copies :
  assert property (@(posedge clk) disable iff (!rst_n) align_group_valid == {GROUPS{align_valid}});

  a_side_copies :
  assert property (@(posedge clk) disable iff (!rst_n) side_group_valid == {GROUPS{side_valid}});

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

endmodule

// Checker binding
bind fd_demapper fd_demapper_checker #(
    .GROUPS      (GROUPS),
    .ALIGN_STAGES(MASK_LAT),
    .SIDE_STAGES (SIDE_STAGES)
) u_fd_demapper_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .align_valid       ({align_valid_q[MASK_LAT-2:0], in_valid_q}),
    .align_group_valid (align_group_valid),
    .side_valid        (pipe_valid_q[LLR_STAGE-ALIGN_STAGE-2:SYMBOL_STAGE-ALIGN_STAGE-1]),
    .side_group_valid  (side_group_valid),
    .pilot_valid       (u_noise_x.valid_q[3]),
    .pilot_count       (u_noise_x.pilot_count),
    .noise_valid       (noise_valid),
    .control_valid     (control_valid),
    .line_write        (aligned_valid),
    .control_read      (control_read),
    .line_read         (line_read),
    .control_depth     (8'(CONTROL_DEPTH)),
    .line_depth        (8'(LINE_DEPTH)),
    .dm_fec_valid      (dm_fec_valid),
    .dm_fec_llr        (dm_fec_llr),
    .dm_fec_lane_mask  (dm_fec_lane_mask),
    .dm_fec_frame_start(dm_fec_frame_start),
    .dm_fec_start_lane (dm_fec_start_lane),
    .dm_fec_damaged    (dm_fec_damaged),
    .dm_ctrl_status    (dm_ctrl_status)
);
