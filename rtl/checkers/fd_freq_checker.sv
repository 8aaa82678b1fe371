// Frequency offset estimator assertions
module fd_freq_checker
  import fd_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           eq_foe_valid,
    input logic          [     SEQ_W-1:0] eq_foe_seq,
    input logic                           feedback_valid,
    input logic          [     SEQ_W-1:0] feedback_seq,
    input logic                           foe_fs_valid,
    input symbol_block_t                  foe_fs_block,
    input block_tag_t                     foe_fs_tag,
    input nco_tag_t                       foe_fs_nco,
    input foe_status_t                    foe_ctrl_status,
    input logic                           search_start,
    input logic                           search_land,
    input logic                           capture_shift,
    input logic                           rotate,
    input logic                           issue_valid,
    input logic                           result_write,
    input logic                           search_busy,
    input logic          [FOE_PASS_W-1:0] pass,
    input logic          [FOE_PASS_W-1:0] pass_last,
    input logic                           settings_load,
    input logic signed   [     NCO_W-1:0] settings_freq_base,
    input logic signed   [     NCO_W-1:0] search_result,
    input logic signed   [     NCO_W-1:0] cfg_freq_base,
    input logic                           copied,
    input logic                           result_pending
);

  localparam int LATENCY = 9;
  localparam int CAPTURE_BLOCKS = FOE_CAPTURE_LEN / LANES;
  localparam int CAPTURE_COUNT_W = $clog2(CAPTURE_BLOCKS + 2);
  // Control's copy of a result shows on ctrl_foe_cfg 11 cycles after the landing block
  localparam int PENDING_MAX = LATENCY + 2;
  localparam int PENDING_W = $clog2(PENDING_MAX + 2);

  logic [LATENCY-1:0] valid_delay_q;
  logic seen_q;
  logic [SEQ_W-1:0] last_seq_q;
  logic seen;
  logic [SEQ_W-1:0] last_seq;
  logic [SEQ_W-1:0] result_age;
  logic started_q;
  logic running_q;
  logic [CAPTURE_COUNT_W-1:0] captured_q;
  logic [1:0] results_q;
  logic begin_search;
  logic own_land;
  int blocks_q;
  logic [LATENCY-1:0] start_delay_q;
  logic [LATENCY-1:0] land_delay_q;
  logic [PENDING_W-1:0] pending_cycles_q;

  // Latency and seen tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_delay_q <= '0;
      seen_q <= 1'b0;
      last_seq_q <= '0;
    end else begin
      valid_delay_q <= {valid_delay_q[LATENCY-2:0], eq_foe_valid};
      seen_q <= seen;
      last_seq_q <= last_seq;
    end
  end

  // Newest input block
  assign seen = seen_q | eq_foe_valid;
  assign last_seq = eq_foe_valid ? eq_foe_seq : last_seq_q;
  assign result_age = last_seq - feedback_seq;

  // Fixed latency
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) foe_fs_valid == valid_delay_q[LATENCY-1]);

  // Feedback before its read
  a_feedback_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(feedback_valid && seen) || (result_age < SEQ_W'(DELAY_FREQ))
      || ((result_age == SEQ_W'(DELAY_FREQ)) && eq_foe_valid));

  // Known outputs on valid
  a_block_known :
  assert property (@(posedge clk) disable iff (!rst_n) !foe_fs_valid || !$isunknown(
      {foe_fs_block, foe_fs_tag, foe_fs_nco}
  ));

  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(foe_ctrl_status));

  // Search done on landing block
  a_search_done_on_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      !foe_ctrl_status.search_done || (foe_fs_valid && (foe_ctrl_status.freq == foe_fs_nco.freq)));

  // Own view of the search. Every start is taken, and only the latest start can land, so an
  // abandoned search never lands.
  assign begin_search = eq_foe_valid && search_start;
  assign own_land = eq_foe_valid && running_q && (blocks_q == FOE_SEARCH_BLOCKS);

  // Own search model
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q  <= 1'b0;
      running_q  <= 1'b0;
      captured_q <= '0;
      results_q  <= '0;
      blocks_q   <= 0;
    end else begin
      if (begin_search) begin
        started_q  <= 1'b1;
        running_q  <= 1'b1;
        captured_q <= CAPTURE_COUNT_W'(1);
        results_q  <= '0;
        blocks_q   <= 1;
      end else begin
        if (own_land) begin
          running_q <= 1'b0;
        end else if (eq_foe_valid && running_q) begin
          blocks_q <= blocks_q + 1;
        end
        if (capture_shift && (captured_q != '1)) begin
          captured_q <= captured_q + 1'b1;
        end
        if (result_write && (results_q != '1)) begin
          results_q <= results_q + 1'b1;
        end
      end
    end
  end

  // Start and landing reports, with the latency of the blocks that cause them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_delay_q <= '0;
      land_delay_q  <= '0;
    end else begin
      start_delay_q <= {start_delay_q[LATENCY-2:0], begin_search};
      land_delay_q  <= {land_delay_q[LATENCY-2:0], own_land};
    end
  end

  a_land_own :
  assert property (@(posedge clk) disable iff (!rst_n) search_land == own_land);

  a_search_started_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      foe_ctrl_status.search_started == start_delay_q[LATENCY-1]);

  a_search_done_after_own_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      foe_ctrl_status.search_done == land_delay_q[LATENCY-1]);

  // Capture count
  a_capture_start :
  assert property (@(posedge clk) disable iff (!rst_n) !begin_search || capture_shift);

  a_capture_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !capture_shift || begin_search || (running_q && (captured_q < CAPTURE_COUNT_W'(CAPTURE_BLOCKS))));

  a_capture_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      !search_land || (captured_q == CAPTURE_COUNT_W'(CAPTURE_BLOCKS)));

  // Capture stable while read. A start that abandons a search shifts in its block 0 in place of
  // the rotation for the abandoned passes, which the start drops.
  a_capture_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(capture_shift && rotate) || (begin_search && running_q && !own_land));

  // No result without start
  a_no_land_without_start :
  assert property (@(posedge clk) disable iff (!rst_n) !search_land || started_q);

  a_no_issue_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_valid || running_q);

  // One result per search
  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      !result_write || (running_q && (results_q == '0)));

  a_result_at_land :
  assert property (@(posedge clk) disable iff (!rst_n) !search_land || (results_q == 2'd1));

  // Busy follows running flag
  a_busy_is_running :
  assert property (@(posedge clk) disable iff (!rst_n) search_busy == running_q);

  // Legal pass count
  a_pass_last_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      !issue_valid || (pass_last == FOE_PASS_W'(FOE_COARSE_PASSES - 1))
      || (pass_last == FOE_PASS_W'(FOE_FINE_PASSES - 1)));

  a_pass_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_valid || (pass <= pass_last));

  // Pending result until control's copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_cycles_q <= '0;
    end else if (!result_pending) begin
      pending_cycles_q <= '0;
    end else if (pending_cycles_q != '1) begin
      pending_cycles_q <= pending_cycles_q + 1'b1;
    end
  end

  a_pending_after_land :
  assert property (@(posedge clk) disable iff (!rst_n) search_land |=> result_pending);

  a_pending_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      !result_pending || (pending_cycles_q < PENDING_W'(PENDING_MAX)));

  a_pending_until_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_pending && !copied |=> result_pending);

  a_copy_holds_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_pending && copied |-> cfg_freq_base == search_result);

  a_commit_keeps_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      settings_load && (result_pending || search_land) |=> settings_freq_base == $past(
      search_result
  ));

endmodule

// Checker binding
bind fd_freq fd_freq_checker u_fd_freq_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .eq_foe_valid      (eq_foe_valid),
    .eq_foe_seq        (eq_foe_tag.seq),
    .feedback_valid    (cpr_foe_freq.valid),
    .feedback_seq      (cpr_foe_freq.seq),
    .foe_fs_valid      (foe_fs_valid),
    .foe_fs_block      (foe_fs_block),
    .foe_fs_tag        (foe_fs_tag),
    .foe_fs_nco        (foe_fs_nco),
    .foe_ctrl_status   (foe_ctrl_status),
    .search_start      (search_start),
    .search_land       (search_land),
    .capture_shift     (u_search.capture_shift),
    .rotate            (u_search.valid_e2),
    .issue_valid       (u_search.issue_valid),
    .result_write      (u_search.u_rank.result_load),
    .search_busy       (foe_ctrl_search_busy),
    .pass              (u_search.pass_q),
    .pass_last         (u_search.pass_last_q),
    .settings_load     (u_nco.settings_load),
    .settings_freq_base(u_nco.settings_q.freq_base),
    .search_result     (search_result),
    .cfg_freq_base     (ctrl_foe_cfg.freq_base),
    .copied            (ctrl_foe_copied),
    .result_pending    (u_nco.result_pending_q)
);
