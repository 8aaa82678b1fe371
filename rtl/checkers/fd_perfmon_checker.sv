// Assertions of the performance monitor
module fd_perfmon_checker
  import fd_pkg::*;
  import fd_perfmon_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              datapath_rst_n,
    input logic                              ctrl_soft_reset,
    input logic                              cpr_pm_valid,
    input logic           [     INDEX_W-1:0] frame_index,
    input logic           [       LANES-1:0] pilot,
    input logic                              in_valid,
    input logic                              pilot_x_valid,
    input logic                              pilot_y_valid,
    input logic                              ram_enable,
    input logic                              ram_write,
    input logic                              read_d1,
    input logic                              read_d2,
    input logic                              read_d3,
    input capture_state_e                    capture_state,
    input logic           [CAPTURE_ADDR_W:0] capture_written,
    input logic                              capture_done,
    input logic                              ctrl_pm_read,
    input logic                              regs_snapshot,
    input logic                              regs_clear,
    input pm_counts_t                        live_counts,
    input pm_counts_t                        snapshot_counts,
    input pm_readbacks_t                     readbacks_q,
    input pm_addr_t                          ctrl_pm_addr,
    input logic                              ctrl_pm_write,
    input logic                              read_hit,
    input logic                              read_only,
    input logic                              read_wait,
    input logic                              read_refused,
    input logic                              data_valid
);

  localparam int PILOT_LAT = 6;

  // Pilot flags that fit the block's frame index. The pilot select ORs each
  // aligned group of lanes, so a second pilot in a group would corrupt the sums.
  logic [LANES-1:0] header_pilot;
  logic [PILOT_GROUPS-1:0] crowded_group;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      header_pilot[lane] = pilot[lane] && ((frame_index + INDEX_W'(lane)) < INDEX_W'(HEADER_LEN));
    end
    for (int group = 0; group < PILOT_GROUPS; group++) begin
      crowded_group[group] = !$onehot0(pilot[group*PILOT_GROUP+:PILOT_GROUP]);
    end
  end

  a_pilot_outside_header :
  assert property (@(posedge clk) disable iff (!datapath_rst_n)
      cpr_pm_valid |-> header_pilot == '0);

  a_one_pilot_per_group :
  assert property (@(posedge clk) disable iff (!datapath_rst_n)
      cpr_pm_valid |-> crowded_group == '0);

  // Pilot pipeline
  a_pilots_in_step :
  assert property (@(posedge clk) disable iff (!datapath_rst_n) pilot_x_valid == pilot_y_valid);

  a_pilot_latency :
  assert property (@(posedge clk) disable iff (!datapath_rst_n)
      in_valid |-> ##PILOT_LAT pilot_x_valid);

  // The single RAM port never reads and writes in one cycle
  a_ram_read_or_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_write && read_d1));

  a_ram_write_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_write || ram_enable);

  // A RAM read is requested only while idle and finishes before a capture can start
  a_read_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ctrl_pm_read || capture_state == CAPTURE_IDLE);

  a_read_before_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(read_d1 || read_d2 || read_d3) || capture_state == CAPTURE_IDLE);

  a_one_read_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(read_d1) + 32'(read_d2) + 32'(read_d3) + 32'(ctrl_pm_read) <= 1);

  // Capture count and state
  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_written <= (CAPTURE_ADDR_W + 1)'(CAPTURE_DEPTH));

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_state inside {CAPTURE_IDLE, CAPTURE_ARMED, CAPTURE_RUNNING});

  a_done_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      !capture_done || capture_written == (CAPTURE_ADDR_W + 1)'(CAPTURE_DEPTH));

  a_running_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_state != CAPTURE_RUNNING || capture_written < (CAPTURE_ADDR_W + 1)'(CAPTURE_DEPTH));

  // A snapshot is the whole live set of the cycle before
  a_snapshot_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) regs_snapshot |=> snapshot_counts == $past(
      live_counts
  ));

  a_snapshot_held :
  assert property (@(posedge clk) disable iff (!rst_n) !regs_snapshot |=> snapshot_counts == $past(
      snapshot_counts
  ));

  // Live values only grow between clears
  a_live_grows :
  assert property (@(posedge clk) disable iff (!rst_n)
      !regs_clear |=> live_counts.x.signal >= $past(
      live_counts.x.signal
  ) && live_counts.x.error >= $past(
      live_counts.x.error
  ) && live_counts.x.pilots >= $past(
      live_counts.x.pilots
  ) && live_counts.y.signal >= $past(
      live_counts.y.signal
  ) && live_counts.y.error >= $past(
      live_counts.y.error
  ) && live_counts.y.pilots >= $past(
      live_counts.y.pilots
  ));

  // The soft reset bit, not the datapath reset, ends the blocks that count. A clear
  // and a snapshot still act while it is set.
  pm_counts_t live_without_block_q;

  always_ff @(posedge clk) begin
    live_without_block_q <= regs_clear ? '0 : live_counts;
  end

  a_live_held_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_soft_reset |=> live_counts == live_without_block_q);

  a_readbacks_reset_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_soft_reset |=> readbacks_q == PM_READBACKS_RESET);

  a_no_capture_write_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_soft_reset |-> !ram_write);

  a_errors_within_pilots :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_counts.x.pilots == '1 || live_counts.x.decision_errors <= live_counts.x.pilots);

  // A data read during a capture is refused without a wait, and RAM data
  // comes back only for a read that was asked for three cycles before.
  logic data_address;
  logic capture_busy;

  assign data_address = ctrl_pm_addr == ADDR_CAPTURE_DATA;
  assign capture_busy = capture_state != CAPTURE_IDLE;

  a_refused_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_address && !ctrl_pm_write |-> read_refused == capture_busy);

  a_no_wait_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n) data_address && capture_busy |-> !read_wait);

  a_data_read_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_address && !ctrl_pm_write |-> read_hit && read_only);

  a_no_data_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n) capture_busy |-> !data_valid);

  a_data_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> read_d3);

  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_pm_read |-> ##3 data_valid);

endmodule

bind fd_perfmon fd_perfmon_checker u_fd_perfmon_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .datapath_rst_n (datapath_rst_n),
    .ctrl_soft_reset(ctrl_pm_soft_reset),
    .cpr_pm_valid   (cpr_pm_valid),
    .frame_index    (cpr_pm_frame.index),
    .pilot          (cpr_pm_pilots.pilot),
    .in_valid       (in_valid_q),
    .pilot_x_valid  (pilot_x_valid),
    .pilot_y_valid  (pilot_y_valid),
    .ram_enable     (u_capture.ram_enable),
    .ram_write      (u_capture.write_block),
    .read_d1        (u_capture.read_q1),
    .read_d2        (u_capture.read_q2),
    .read_d3        (u_capture.read_q3),
    .capture_state  (u_capture.state_q),
    .capture_written(u_capture.written_q),
    .capture_done   (u_capture.done_q),
    .ctrl_pm_read   (ctrl_pm_read),
    .regs_snapshot  (regs_snapshot),
    .regs_clear     (regs_clear),
    .live_counts    (live_counts),
    .snapshot_counts(snapshot_counts),
    .readbacks_q    (readbacks_q),
    .ctrl_pm_addr   (ctrl_pm_addr),
    .ctrl_pm_write  (ctrl_pm_write),
    .read_hit       (pm_ctrl_read_hit),
    .read_only      (pm_ctrl_read_only),
    .read_wait      (pm_ctrl_read_wait),
    .read_refused   (pm_ctrl_read_refused),
    .data_valid     (pm_ctrl_data_valid)
);
