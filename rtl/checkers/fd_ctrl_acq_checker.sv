// Acquisition sequencer invariants
module fd_ctrl_acq_checker
  import fd_pkg::*;
  import fd_ctrl_pkg::*;
  import fd_ctrl_acq_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           apb_acq_write,
    input reg_addr_t                      apb_acq_addr,
    input logic                           apb_acq_hold_data,
    input logic                           apb_acq_hold_strobe,
    input logic                           regs_acq_soft_reset_d,
    input logic                           los_acq_set,
    input logic                           fe_acq_block,
    input logic                           scan_started,
    input logic                           scan_done,
    input logic                           search_started,
    input logic                           search_done,
    input logic                           commit_scan,
    input logic                           commit_copy,
    input logic                           commit_finish,
    input logic                           acq_cfg_write,
    input logic                           acq_commit_request,
    input logic                           acq_irq_timeout,
    input logic                           hold_q,
    input acq_step_e                      step_q,
    input logic         [ACQ_LIMIT_W-1:0] count_q,
    input logic         [ACQ_LIMIT_W-1:0] time_count_q,
    input acq_limit_t                     limit,
    input event_count_t                   timeout_count_q,
    input event_count_t                   los_count_q
);

  // Low during rst_n, so the properties need no reset term of their own.
  logic checking_q;

  // Own model signals
  logic hold_write;
  logic hold_d;
  logic los_event;
  logic entered;
  logic writing_step;
  logic timeout_step;
  logic advance;

  logic hold_next_q;
  logic soft_reset_q;
  logic soft_reset_held;
  logic soft_reset_held_q;
  logic los_event_q;
  logic timeout_q;
  logic block_q;
  acq_step_e step_past_q;
  logic [ACQ_LIMIT_W-1:0] count_past_q;
  logic [ACQ_LIMIT_W-1:0] time_count_past_q;
  event_count_t timeout_count_past_q;
  event_count_t los_count_past_q;

  // Own results of SCAN and SEARCH, from the start reports seen in the step
  logic scan_start_seen_q;
  logic scan_own_done_q;
  logic scan_own_applied_q;
  logic search_start_seen_q;
  logic search_own_done_q;
  logic in_scan;
  logic in_search;

  // Own commit of the step, from its write to the edge that sets COMMIT_DONE
  logic fields_waiting_q;
  logic commit_running_q;
  logic waiting;
  logic waiting_q;

  // Own hold write and restarts
  assign hold_write = apb_acq_write && (apb_acq_addr == ADDR_ACQ_CONTROL) && apb_acq_hold_strobe;
  assign hold_d = hold_write ? apb_acq_hold_data : hold_q;
  assign soft_reset_held = regs_acq_soft_reset_d || soft_reset_q;
  assign los_event = los_acq_set && (step_q != ACQ_OFF) && (step_q != ACQ_DETECT);
  assign entered = step_q != step_past_q;
  assign writing_step = (step_q == ACQ_SCAN) || (step_q == ACQ_TIMING) || (step_q == ACQ_CMA)
      || (step_q == ACQ_SEARCH) || (step_q == ACQ_PILOT) || (step_q == ACQ_RDE)
      || (step_q == ACQ_DD);
  assign timeout_step = (step_q == ACQ_DETECT) || (step_q == ACQ_SCAN)
      || (step_q == ACQ_SEARCH) || (step_q == ACQ_FRAME);
  assign advance = (step_past_q != ACQ_OFF) && (step_q == acq_step_e'(step_past_q + 1'b1));

  // Assertion enable and model
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
      hold_next_q <= 1'b0;
      soft_reset_q <= 1'b0;
      soft_reset_held_q <= 1'b0;
      los_event_q <= 1'b0;
      timeout_q <= 1'b0;
      block_q <= 1'b0;
      step_past_q <= ACQ_DETECT;
      count_past_q <= '0;
      time_count_past_q <= '0;
      timeout_count_past_q <= '0;
      los_count_past_q <= '0;
    end else begin
      checking_q <= 1'b1;
      hold_next_q <= hold_d;
      soft_reset_q <= regs_acq_soft_reset_d;
      soft_reset_held_q <= soft_reset_held;
      los_event_q <= los_event;
      timeout_q <= acq_irq_timeout;
      block_q <= fe_acq_block;
      step_past_q <= step_q;
      count_past_q <= count_q;
      time_count_past_q <= time_count_q;
      timeout_count_past_q <= timeout_count_q;
      los_count_past_q <= los_count_q;
    end
  end

  // A step starts its own results afresh in its entry cycle.
  assign in_scan   = (step_q == ACQ_SCAN) && !entered;
  assign in_search = (step_q == ACQ_SEARCH) && !entered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_start_seen_q <= 1'b0;
      scan_own_done_q <= 1'b0;
      scan_own_applied_q <= 1'b0;
      search_start_seen_q <= 1'b0;
      search_own_done_q <= 1'b0;
    end else begin
      scan_start_seen_q <= (in_scan && scan_start_seen_q) || ((step_q == ACQ_SCAN) && scan_started);
      scan_own_done_q <= in_scan && (scan_own_done_q || (scan_start_seen_q && scan_done));
      scan_own_applied_q <= in_scan && (scan_own_applied_q || (scan_own_done_q && commit_scan));
      search_start_seen_q <= (in_search && search_start_seen_q)
          || ((step_q == ACQ_SEARCH) && search_started);
      search_own_done_q <= in_search && (search_own_done_q || (search_start_seen_q && search_done));
    end
  end

  // A write waits for the next copy, and a copy in the write cycle belongs to an earlier
  // commit. Flags left from the step before do not count in an entry cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fields_waiting_q <= 1'b0;
      commit_running_q <= 1'b0;
      waiting_q <= 1'b0;
    end else begin
      fields_waiting_q <= acq_cfg_write || (!entered && fields_waiting_q && !commit_copy);
      commit_running_q <= !acq_cfg_write && !entered
          && ((fields_waiting_q && commit_copy) || (commit_running_q && !commit_finish));
      waiting_q <= waiting;
    end
  end

  assign waiting = (entered && writing_step) || (!entered && (fields_waiting_q || commit_running_q))
      || ((step_q == ACQ_SCAN) && scan_own_done_q);

  // SCAN and SEARCH end only on the result of a run that started in the step
  scan_ends_on_own_result :
  assert property (@(posedge clk) !checking_q || !advance || step_past_q != ACQ_SCAN
                   || scan_own_applied_q);

  search_ends_on_own_result :
  assert property (@(posedge clk) !checking_q || !advance || step_past_q != ACQ_SEARCH
                   || search_own_done_q);

  // Step order
  step_in_range :
  assert property (@(posedge clk) !checking_q || step_q <= ACQ_DD);

  one_step_at_a_time :
  assert property (@(posedge clk) !checking_q || !entered || advance || step_q == ACQ_DETECT
                   || step_q == ACQ_OFF);

  off_exactly_when_held :
  assert property (@(posedge clk) !checking_q || hold_q == (step_q == ACQ_OFF));

  // Restart event precedence
  hold_comes_first :
  assert property (@(posedge clk) !checking_q || !hold_next_q || step_q == ACQ_OFF);

  soft_reset_holds_detect :
  assert property (@(posedge clk) !checking_q || !soft_reset_held_q || hold_next_q
                   || step_q == ACQ_DETECT);

  los_restarts_in_detect :
  assert property (@(posedge clk) !checking_q || !los_event_q || hold_next_q || soft_reset_held_q
                   || step_q == ACQ_DETECT);

  // Shadow writes and commit requests
  request_is_the_write :
  assert property (@(posedge clk) !checking_q || acq_commit_request == acq_cfg_write);

  request_on_entry :
  assert property (@(posedge clk) !checking_q || !entered || !writing_step
                   || acq_commit_request == !(hold_d || soft_reset_held || los_event));

  request_only_on_entry_or_frame :
  assert property (@(posedge clk) !checking_q || !acq_commit_request
                   || (entered && writing_step) || step_q == ACQ_FRAME);

  no_write_while_held :
  assert property (@(posedge clk) !checking_q || !acq_cfg_write || (!hold_d && !soft_reset_held));

  // Block count
  count_zero_on_entry :
  assert property (@(posedge clk) !checking_q || !entered || count_q == '0);

  count_follows_blocks :
  assert property (@(posedge clk) !checking_q || entered || timeout_q || hold_next_q
                   || soft_reset_held_q
                   || count_q == ((count_past_q == '1) ? count_past_q
                                                       : count_past_q + ACQ_LIMIT_W'(block_q)));

  // Timeout count
  time_count_zero_on_entry :
  assert property (@(posedge clk) !checking_q || !entered || time_count_q == '0);

  time_count_held_while_waiting :
  assert property (@(posedge clk) !checking_q || !waiting_q || time_count_q <= time_count_past_q);

  time_count_follows_blocks :
  assert property (@(posedge clk) !checking_q || entered || timeout_q || hold_next_q
                   || soft_reset_held_q
                   || time_count_q == ((time_count_past_q == '1) ? time_count_past_q
                       : time_count_past_q + ACQ_LIMIT_W'(block_q && !waiting_q)));

  // Restarts and their counters
  no_timeout_while_waiting :
  assert property (@(posedge clk) !checking_q || !acq_irq_timeout || !waiting);

  timeout_at_limit :
  assert property (@(posedge clk) !checking_q || !acq_irq_timeout
                   || (timeout_step && limit != '0 && time_count_q == limit && !hold_d
                       && !soft_reset_held && !los_event));

  timeout_restarts_detect :
  assert property (@(posedge clk) !checking_q || !timeout_q
                   || (step_q == ACQ_DETECT && count_q == '0));

  timeouts_counted :
  assert property (@(posedge clk) !checking_q
                   || timeout_count_q == timeout_count_past_q + EVENT_COUNT_W'(timeout_q));

  los_restarts_counted :
  assert property (@(posedge clk) !checking_q
                   || los_count_q == los_count_past_q
                      + EVENT_COUNT_W'(los_event_q && !hold_next_q && !soft_reset_held_q));

endmodule

// Checker binding
bind fd_ctrl_acq fd_ctrl_acq_checker u_acq_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .apb_acq_write        (apb_acq_write),
    .apb_acq_addr         (apb_acq_addr),
    .apb_acq_hold_data    (apb_acq_wdata[0]),
    .apb_acq_hold_strobe  (apb_acq_wstrb[0]),
    .regs_acq_soft_reset_d(regs_acq_soft_reset_d),
    .los_acq_set          (los_acq_set),
    .fe_acq_block         (fe_acq_block),
    .scan_started         (cdc_acq_scan_started),
    .scan_done            (cdc_acq_scan_done),
    .search_started       (foe_acq_search_started),
    .search_done          (foe_acq_search_done),
    .commit_scan          (commit_acq_scan),
    .commit_copy          (commit_acq_copy),
    .commit_finish        (commit_acq_finish),
    .acq_cfg_write        (acq_cfg_write),
    .acq_commit_request   (acq_commit_request),
    .acq_irq_timeout      (acq_irq_timeout),
    .hold_q               (hold_q),
    .step_q               (step_q),
    .count_q              (count_q),
    .time_count_q         (time_count_q),
    .limit                (limit),
    .timeout_count_q      (timeout_count_q),
    .los_count_q          (los_count_q)
);
