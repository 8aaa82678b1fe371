// Commit, interrupt and configuration invariants of the control unit. Each
// property is one expression over the current cycle and a few history flops.
module fd_ctrl_checker
  import fd_pkg::*;
  import fd_ctrl_pkg::*;
#(
    parameter int STATUS_EVENTS = 14
) (
    input logic          clk,
    input logic          rst_n,
    input logic          ctrl_soft_reset,
    input logic [STATUS_EVENTS-1:0] status_events_q,
    input logic [POWER_W-1:0]       fe_power_q,
    input fe_status_t    fe_status_q,
    input cdc_status_t   cdc_status_q,
    input tr_status_t    tr_status_q,
    input eq_status_t    eq_status_q,
    input foe_status_t   foe_status_q,
    input fs_status_t    fs_status_q,
    input cpr_status_t   cpr_status_q,
    input logic          ctrl_cdc_prepare,
    input logic          ctrl_fe_commit,
    input logic          cdc_bank_ready_q,
    input logic          dm_commit_done_q,
    input commit_state_e commit_state,
    input logic          commit_regs_busy,
    input logic          commit_regs_pending,
    input logic          commit_cfg_copy,
    input logic          commit_cfg_finish,
    input logic          commit_cfg_reload,
    input logic          commit_regs_reload_pending,
    input logic          commit_cfg_scan,
    input logic          commit_regs_scan_pending,
    input logic [31:0]   scan_request_beta_q,
    input logic          search_load,
    input logic [31:0]   search_freq,
    input logic          search_busy_q,
    input logic          regs_commit_soft_reset_d,
    input irq_vec_t      event_irq_set,
    input irq_vec_t      irq_regs_status,
    input irq_vec_t      regs_irq_enable,
    input logic          irq,
    input cfg_set_t      cfg_active
);

  localparam int SINCE_W = 4;
  localparam int FE_COMMIT_GAP = PREPARE_GUARD_CYCLES + 1;

  // Low during rst_n, so the properties need no reset term of their own.
  logic checking_q;
  logic prepare_q;
  logic fe_commit_q;
  logic prepared_q;
  logic issued_q;
  logic in_flight_q;
  logic bank_ready_seen_q;
  logic [SINCE_W-1:0] since_prepare_q;
  logic irq_expected_q;
  irq_vec_t event_q;
  cfg_set_t active_past_q;
  logic copy_q;
  logic finish_q;
  logic reload_q;
  logic scan_q;
  logic [31:0] scan_beta_past_q;
  logic search_load_q;
  logic [31:0] search_freq_past_q;
  logic pending_in_soft_reset_q;
  logic soft_reset_past_q;
  logic [POWER_W-1:0] fe_power_past_q;

  // Assertion enable and history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
      prepare_q <= 1'b0;
      fe_commit_q <= 1'b0;
      prepared_q <= 1'b0;
      issued_q <= 1'b0;
      in_flight_q <= 1'b0;
      bank_ready_seen_q <= 1'b0;
      since_prepare_q <= '0;
      irq_expected_q <= 1'b0;
      event_q <= '0;
      active_past_q <= CFG_RESET;
      copy_q <= 1'b0;
      finish_q <= 1'b0;
      reload_q <= 1'b0;
      scan_q <= 1'b0;
      scan_beta_past_q <= '0;
      search_load_q <= 1'b0;
      search_freq_past_q <= '0;
      pending_in_soft_reset_q <= 1'b0;
      soft_reset_past_q <= 1'b0;
      fe_power_past_q <= '0;
    end else begin
      checking_q <= 1'b1;
      prepare_q <= ctrl_cdc_prepare;
      fe_commit_q <= ctrl_fe_commit;
      prepared_q <= ~regs_commit_soft_reset_d & ~ctrl_fe_commit
                    & (prepared_q | ctrl_cdc_prepare);
      issued_q <= ~ctrl_cdc_prepare & (issued_q | ctrl_fe_commit);
      in_flight_q <= ~regs_commit_soft_reset_d & ~commit_cfg_finish
                     & (in_flight_q | ctrl_fe_commit);
      bank_ready_seen_q <= cdc_bank_ready_q;
      if (ctrl_cdc_prepare) begin
        since_prepare_q <= SINCE_W'(1);
      end else if (since_prepare_q != '1) begin
        since_prepare_q <= since_prepare_q + 1'b1;
      end
      irq_expected_q <= |(irq_regs_status & regs_irq_enable);
      event_q <= event_irq_set;
      active_past_q <= cfg_active;
      copy_q <= commit_cfg_copy;
      finish_q <= commit_cfg_finish;
      reload_q <= commit_cfg_reload;
      scan_q <= commit_cfg_scan;
      scan_beta_past_q <= scan_request_beta_q;
      search_load_q <= search_load;
      search_freq_past_q <= search_freq;
      pending_in_soft_reset_q <= regs_commit_soft_reset_d & commit_regs_pending;
      soft_reset_past_q <= ctrl_soft_reset;
      fe_power_past_q <= fe_power_q;
    end
  end

  // Commit handshake
  prepare_is_a_pulse :
  assert property (@(posedge clk) !checking_q || !(ctrl_cdc_prepare && prepare_q));

  fe_commit_is_a_pulse :
  assert property (@(posedge clk) !checking_q || !(ctrl_fe_commit && fe_commit_q));

  fe_commit_after_prepare :
  assert property (@(posedge clk) !checking_q || !ctrl_fe_commit || prepared_q);

  fe_commit_after_bank_ready :
  assert property (@(posedge clk) !checking_q || !ctrl_fe_commit || bank_ready_seen_q);

  fe_commit_after_guard :
  assert property (@(posedge clk) !checking_q || !ctrl_fe_commit
                   || since_prepare_q >= SINCE_W'(FE_COMMIT_GAP));

  one_fe_commit_per_commit :
  assert property (@(posedge clk) !checking_q || !(ctrl_fe_commit && issued_q));

  busy_while_marker_in_flight :
  assert property (@(posedge clk) !checking_q || !in_flight_q || commit_regs_busy);

  busy_with_prepare :
  assert property (@(posedge clk) !checking_q || !ctrl_cdc_prepare || commit_regs_busy);

  // The datapath can finish a commit in the cycle that sets the soft reset, and
  // control sees that pulse one cycle later in HOLD, where it is ignored.
  commit_done_only_in_flight :
  assert property (@(posedge clk) !checking_q || !dm_commit_done_q || in_flight_q
                   || ctrl_soft_reset);

  copy_only_when_idle :
  assert property (@(posedge clk) !checking_q || !commit_cfg_copy || commit_state == COMMIT_IDLE);

  pending_starts_when_idle :
  assert property (@(posedge clk) !checking_q || !commit_regs_pending
                   || commit_state != COMMIT_IDLE || regs_commit_soft_reset_d
                   || commit_cfg_copy);

  // Same-header reload
  reload_served_at_commit_start :
  assert property (@(posedge clk) !checking_q || !commit_cfg_reload
                   || commit_state == COMMIT_IDLE || commit_state == COMMIT_START);

  reload_request_starts_when_idle :
  assert property (@(posedge clk) !checking_q || !commit_regs_reload_pending
                   || commit_state != COMMIT_IDLE || regs_commit_soft_reset_d
                   || commit_cfg_reload);

  reload_request_clear_in_soft_reset :
  assert property (@(posedge clk) !checking_q || !ctrl_soft_reset || !commit_regs_reload_pending);

  reload_reaches_active_copy :
  assert property (@(posedge clk) !checking_q || !reload_q || cfg_active.eq.y_reload);

  // Dispersion scan result
  scan_served_at_commit_start :
  assert property (@(posedge clk) !checking_q || !commit_cfg_scan
                   || commit_state == COMMIT_IDLE || commit_state == COMMIT_START);

  scan_request_starts_when_idle :
  assert property (@(posedge clk) !checking_q || !commit_regs_scan_pending
                   || commit_state != COMMIT_IDLE || regs_commit_soft_reset_d
                   || commit_cfg_scan);

  scan_request_clear_in_soft_reset :
  assert property (@(posedge clk) !checking_q || !ctrl_soft_reset || !commit_regs_scan_pending);

  scan_reaches_active_copy :
  assert property (@(posedge clk) !checking_q || !scan_q || cfg_active.cdc.beta == scan_beta_past_q);

  // Frequency search result
  search_reaches_active_copy :
  assert property (@(posedge clk) !checking_q || !search_load_q
                   || cfg_active.foe.freq_base == search_freq_past_q);

  search_busy_clear_after_soft_reset :
  assert property (@(posedge clk) !checking_q || !ctrl_soft_reset || !search_busy_q
                   || !$past(ctrl_soft_reset));

  // Soft reset
  soft_reset_clears_busy :
  assert property (@(posedge clk) !checking_q || !ctrl_soft_reset || !commit_regs_busy);

  soft_reset_stops_pulses :
  assert property (@(posedge clk) !checking_q || !ctrl_soft_reset
                   || (!ctrl_cdc_prepare && !ctrl_fe_commit));

  // A commit due in the cycle that sets the soft reset does not start, and
  // its request waits for the release.
  soft_reset_write_stops_copy :
  assert property (@(posedge clk) !checking_q || !regs_commit_soft_reset_d || !commit_cfg_copy);

  soft_reset_keeps_pending :
  assert property (@(posedge clk) !checking_q || !pending_in_soft_reset_q || commit_regs_pending);

  soft_reset_holds_sequencer :
  assert property (@(posedge clk) !checking_q || ctrl_soft_reset == (commit_state == COMMIT_HOLD));

  // Unit status at the end of a cycle in which the soft reset bit reads 1: no valid or
  // event is registered, so no count, interrupt, request or loss-of-signal step follows,
  // and every value field takes the units' reset status.
  soft_reset_drops_unit_events :
  assert property (@(posedge clk) !checking_q || !soft_reset_past_q || status_events_q == '0);

  soft_reset_registers_reset_status :
  assert property (@(posedge clk) !checking_q || !soft_reset_past_q
                   || (fe_status_q == FE_STATUS_RESET && cdc_status_q == CDC_STATUS_RESET
                       && tr_status_q == TR_STATUS_RESET && eq_status_q == EQ_STATUS_RESET
                       && foe_status_q == FOE_STATUS_RESET && fs_status_q == FS_STATUS_RESET
                       && cpr_status_q == CPR_STATUS_RESET));

  soft_reset_holds_power :
  assert property (@(posedge clk) !checking_q || !soft_reset_past_q
                   || fe_power_q == fe_power_past_q);

  // Interrupt checks
  irq_follows_status :
  assert property (@(posedge clk) !checking_q || irq == irq_expected_q);

  event_sets_status :
  assert property (@(posedge clk) !checking_q || (irq_regs_status & event_q) == event_q);

  // Active configuration
  active_changes_at_commit :
  assert property (@(posedge clk) !checking_q || cfg_active == active_past_q || copy_q || finish_q
                   || reload_q || scan_q || search_load_q);

  active_formats_agree :
  assert property (@(posedge clk) !checking_q || cfg_active.eq.format == cfg_active.frame.format);

  active_in_range :
  assert property (@(posedge clk) !checking_q
                   || (cfg_active.frame.spacing >= SPACING_W'(SPACING_MIN)
                       && cfg_active.frame.spacing <= SPACING_W'(SPACING_MAX)
                       && cfg_active.frame.format != 2'd3 && cfg_active.eq.mode != 2'd3
                       && cfg_active.frame.avg_m != 2'd3 && cfg_active.frame.ml_stages != 2'd3
                       && cfg_active.fs.lock_hits != '0 && cfg_active.fs.unlock_misses != '0));

endmodule

// Checker binding
bind fd_ctrl fd_ctrl_checker u_ctrl_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .ctrl_soft_reset            (ctrl_soft_reset),
    .status_events_q            ({
      fe_status_q.valid,
      fe_marked_q,
      cdc_status_q.scan_done,
      tr_status_q.overflow,
      eq_status_q.singularity,
      foe_status_q.search_done,
      foe_search_busy_q,
      fs_status_q.same_header,
      fs_status_q.locked_event,
      fs_status_q.unlocked_event,
      fs_status_q.header_found,
      cpr_status_q.slip_x,
      cpr_status_q.slip_y,
      dm_commit_done_q
    }),
    .fe_power_q                 (fe_power_q),
    .fe_status_q                (fe_status_q),
    .cdc_status_q               (cdc_status_q),
    .tr_status_q                (tr_status_q),
    .eq_status_q                (eq_status_q),
    .foe_status_q               (foe_status_q),
    .fs_status_q                (fs_status_q),
    .cpr_status_q               (cpr_status_q),
    .ctrl_cdc_prepare           (ctrl_cdc_prepare),
    .ctrl_fe_commit             (ctrl_fe_commit),
    .cdc_bank_ready_q           (cdc_status_q.bank_ready),
    .dm_commit_done_q           (dm_commit_done_q),
    .commit_state               (commit_state),
    .commit_regs_busy           (commit_regs_busy),
    .commit_regs_pending        (commit_regs_pending),
    .commit_cfg_copy            (commit_cfg_copy),
    .commit_cfg_finish          (commit_cfg_finish),
    .commit_cfg_reload          (commit_cfg_reload),
    .commit_regs_reload_pending (commit_regs_reload_pending),
    .commit_cfg_scan            (commit_cfg_scan),
    .commit_regs_scan_pending   (commit_regs_scan_pending),
    .scan_request_beta_q        (scan_request_beta_q),
    .search_load                (foe_status_q.search_done),
    .search_freq                (foe_status_q.freq),
    .search_busy_q              (search_busy_q),
    .regs_commit_soft_reset_d(regs_commit_soft_reset_d),
    .event_irq_set              (event_irq_set),
    .irq_regs_status            (irq_regs_status),
    .regs_irq_enable            (regs_irq_enable),
    .irq                        (irq),
    .cfg_active                 (cfg_active)
);
