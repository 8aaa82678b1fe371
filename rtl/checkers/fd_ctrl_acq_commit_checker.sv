// Sequencer's own commits, tracked from the commit rules rather than its strobes
module fd_ctrl_acq_commit_checker
  import fd_pkg::*;
  import fd_ctrl_pkg::*;
  import fd_ctrl_acq_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     apb_regs_write,
    input reg_addr_t                apb_regs_addr,
    input logic                     apb_go_data,
    input logic                     apb_go_strobe,
    input logic                     regs_commit_soft_reset_d,
    input commit_state_e            commit_state,
    input logic                     commit_regs_pending,
    input logic                     dm_commit_done_q,
    input logic                     ctrl_cdc_prepare,
    input logic                     commit_cfg_copy,
    input logic                     commit_cfg_finish,
    input logic                     fs_swap_q,
    /* verilator lint_off UNUSEDSIGNAL */
    // The Y-row shift field takes the low four bits of the lane distance.
    input logic signed   [LANE_W:0] fs_distance_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     acq_cfg_write,
    input logic                     acq_irq_done,
    input acq_step_e                acq_regs_step,
    input logic                     active_scan_start,
    input logic                     active_loop_enable,
    input logic                     active_timing_track,
    input logic                     active_freeze,
    input logic                     active_tap_init,
    input eq_mode_e                 active_mode,
    input logic                     active_row_exchange,
    input logic signed   [     3:0] active_y_shift,
    input logic                     active_foe_track,
    input logic                     active_search_start
);

  // Low during rst_n, so the properties need no reset term of their own.
  logic checking_q;

  // Commit events
  logic go_write;
  logic copy;
  logic finish;
  logic copy_q;

  // Step changes
  acq_step_e step_past_q;
  logic entered;
  logic advance;
  logic writing_step;

  // Own commit of the current step
  logic fields_waiting_q;
  logic commit_running_q;
  logic step_wrote_q;
  logic own_commit_done;
  logic leave_ready_q;
  logic serves;
  logic served_q;
  acq_step_e written_step_q;
  acq_step_e served_step_q;
  logic sequencer_register;
  logic overwritten_q;
  logic served_overwritten_q;
  logic correction_swap_q;
  logic signed [3:0] correction_shift_q;
  logic fields_match;

  // Copy and end of a commit
  assign go_write = apb_regs_write && (apb_regs_addr == ADDR_COMMIT) && apb_go_strobe && apb_go_data;
  assign copy = (commit_state == COMMIT_IDLE) && (go_write || commit_regs_pending);
  assign finish = (commit_state == COMMIT_MARKED) && dm_commit_done_q;

  // Steps
  assign entered = acq_regs_step != step_past_q;
  assign advance = (step_past_q != ACQ_OFF) && (acq_regs_step == acq_step_e'(step_past_q + 1'b1));
  assign writing_step = (acq_regs_step != ACQ_OFF) && (acq_regs_step != ACQ_DETECT)
      && (acq_regs_step != ACQ_FRAME);

  // Registers the sequencer writes
  assign sequencer_register = (apb_regs_addr == ADDR_CDC_COMMAND)
      || (apb_regs_addr == ADDR_TR_CONTROL) || (apb_regs_addr == ADDR_EQ_CONTROL)
      || (apb_regs_addr == ADDR_EQ_COMMAND) || (apb_regs_addr == ADDR_FOE_CONTROL)
      || (apb_regs_addr == ADDR_FOE_COMMAND);

  // Fields written at the end of cycle e wait for a copy in a later cycle, and
  // a write in the copy cycle itself waits for the next one.
  assign serves = fields_waiting_q && copy && !acq_cfg_write;
  assign own_commit_done = !fields_waiting_q && !commit_running_q
      && (step_wrote_q || !writing_step);

  // Assertion enable and history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q  <= 1'b0;
      step_past_q <= ACQ_DETECT;
      copy_q      <= 1'b0;
    end else begin
      checking_q  <= 1'b1;
      step_past_q <= acq_regs_step;
      copy_q      <= copy && !regs_commit_soft_reset_d;
    end
  end

  // Own commit tracker. Every restart, HOLD and soft reset enter a step, so the
  // tracker starts again with the step.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fields_waiting_q <= 1'b0;
      commit_running_q <= 1'b0;
      step_wrote_q <= 1'b0;
      leave_ready_q <= 1'b0;
      overwritten_q <= 1'b0;
    end else begin
      leave_ready_q <= own_commit_done;
      if (regs_commit_soft_reset_d || (entered && !acq_cfg_write)) begin
        fields_waiting_q <= 1'b0;
        commit_running_q <= 1'b0;
        step_wrote_q <= 1'b0;
        overwritten_q <= 1'b0;
      end else if (acq_cfg_write) begin
        fields_waiting_q <= 1'b1;
        commit_running_q <= !entered && commit_running_q && !finish;
        step_wrote_q <= 1'b1;
        overwritten_q <= 1'b0;
      end else if (serves) begin
        fields_waiting_q <= 1'b0;
        commit_running_q <= 1'b1;
      end else begin
        if (finish) begin
          commit_running_q <= 1'b0;
        end
        if (fields_waiting_q && apb_regs_write && sequencer_register) begin
          overwritten_q <= 1'b1;
        end
      end
    end
  end

  // Fields of a FRAME correction, from the header report that starts it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      correction_swap_q  <= 1'b0;
      correction_shift_q <= '0;
    end else if (acq_cfg_write && (acq_regs_step == ACQ_FRAME)) begin
      correction_swap_q  <= fs_swap_q;
      correction_shift_q <= 4'(fs_distance_q);
    end
  end

  // The copy that serves the step. A timeout can leave the step in the copy
  // cycle, and the copy still carries the fields of the step that wrote them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_step_q <= ACQ_DETECT;
      served_q <= 1'b0;
      served_step_q <= ACQ_DETECT;
      served_overwritten_q <= 1'b0;
    end else begin
      if (acq_cfg_write) begin
        written_step_q <= acq_regs_step;
      end
      served_q <= serves && !regs_commit_soft_reset_d;
      served_step_q <= written_step_q;
      served_overwritten_q <= overwritten_q;
    end
  end

  // Fields of the step table in the active set
  always_comb begin
    unique case (served_step_q)
      ACQ_SCAN: fields_match = active_scan_start && !active_foe_track;
      ACQ_TIMING:
      fields_match = active_loop_enable && !active_timing_track && active_freeze && active_tap_init;
      ACQ_CMA: fields_match = (active_mode == EQ_CMA) && !active_freeze;
      ACQ_SEARCH: fields_match = !active_foe_track && active_search_start;
      ACQ_FRAME:
      fields_match = correction_swap_q ? active_row_exchange : (active_y_shift == correction_shift_q);
      ACQ_PILOT: fields_match = active_foe_track;
      ACQ_RDE: fields_match = active_mode == EQ_RDE;
      ACQ_DD: fields_match = (active_mode == EQ_DD) && active_timing_track;
      default: fields_match = 1'b0;
    endcase
  end

  // Commit events against the sequencer's strobes
  copy_as_specified :
  assert property (@(posedge clk) !checking_q || regs_commit_soft_reset_d
                   || commit_cfg_copy == copy);

  finish_as_specified :
  assert property (@(posedge clk) !checking_q || regs_commit_soft_reset_d
                   || commit_cfg_finish == finish);

  prepare_after_copy :
  assert property (@(posedge clk) !checking_q || !copy_q || ctrl_cdc_prepare);

  // Own commit
  leave_after_own_commit :
  assert property (@(posedge clk) !checking_q || !advance || step_past_q == ACQ_DETECT
                   || leave_ready_q);

  served_fields_reach_active_set :
  assert property (@(posedge clk) !checking_q || !served_q || served_overwritten_q || fields_match);

  frame_corrections_one_at_a_time :
  assert property (@(posedge clk) !checking_q || !acq_cfg_write || acq_regs_step != ACQ_FRAME
                   || entered || (!fields_waiting_q && !commit_running_q));

  one_write_per_entry :
  assert property (@(posedge clk) !checking_q || !acq_cfg_write || entered || !step_wrote_q
                   || acq_regs_step == ACQ_FRAME);

  done_at_dd_finish :
  assert property (@(posedge clk) !checking_q || regs_commit_soft_reset_d
                   || acq_irq_done == (acq_regs_step == ACQ_DD && finish && commit_running_q));

endmodule

// Checker binding
bind fd_ctrl fd_ctrl_acq_commit_checker u_acq_commit_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .apb_regs_write          (apb_regs_write),
    .apb_regs_addr           (apb_regs_addr),
    .apb_go_data             (apb_regs_wdata[0]),
    .apb_go_strobe           (apb_regs_wstrb[0]),
    .regs_commit_soft_reset_d(regs_commit_soft_reset_d),
    .commit_state            (commit_state),
    .commit_regs_pending     (commit_regs_pending),
    .dm_commit_done_q        (dm_commit_done_q),
    .ctrl_cdc_prepare        (ctrl_cdc_prepare),
    .commit_cfg_copy         (commit_cfg_copy),
    .commit_cfg_finish       (commit_cfg_finish),
    .fs_swap_q               (fs_status_q.swap),
    .fs_distance_q           (fs_status_q.lane_distance),
    .acq_cfg_write           (acq_cfg_write),
    .acq_irq_done            (acq_irq_done),
    .acq_regs_step           (acq_regs_step),
    .active_scan_start       (cfg_active.cdc.scan_start),
    .active_loop_enable      (cfg_active.tr.loop_enable),
    .active_timing_track     (cfg_active.tr.track),
    .active_freeze           (cfg_active.eq.freeze),
    .active_tap_init         (cfg_active.eq.tap_init),
    .active_mode             (cfg_active.eq.mode),
    .active_row_exchange     (cfg_active.eq.row_exchange),
    .active_y_shift          (cfg_active.eq.y_shift),
    .active_foe_track        (cfg_active.foe.track_enable),
    .active_search_start     (cfg_active.foe.search_start)
);
