// Dispersion compensator assertions
module fd_cdc_checker
  import fd_pkg::*;
  import fd_cdc_scan_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        fe_cdc_valid,
    input block_tag_t                  fe_cdc_tag,
    input logic                        cfg_scan_start,
    input logic          [       15:0] cfg_scan_blocks,
    input logic                        ctrl_cdc_prepare,
    input logic                        cdc_tr_valid,
    input sample_block_t               cdc_tr_block,
    input block_tag_t                  cdc_tr_tag,
    input tone_fb_t                    cdc_tr_tone,
    input cdc_status_t                 cdc_ctrl_status,
    input logic                        forward_valid,
    input logic                        forward_valid_y,
    input logic                        inverse_valid,
    input logic                        inverse_valid_y,
    input logic                        bank_active_q,
    input logic                        write_bank,
    input logic          [FFT_N/4-1:0] write_row,
    input logic                        scan_start,
    input logic                        scan_report,
    input logic                        scan_pending,
    input logic                        scan_accumulate,
    input logic                        scan_issue,
    input logic                        scan_result_ready,
    input logic signed   [       31:0] scan_pass_beta,
    input logic signed   [       31:0] scan_low,
    input logic signed   [       31:0] scan_high
);

  localparam int STAGES = $clog2(FFT_N);
  localparam int FORWARD_LAT = 3 * STAGES - 4;
  localparam int UNIT_LAT = 2 * FORWARD_LAT + 3;
  localparam int TONE_LAT = FORWARD_LAT + 4 + STAGES / 2;
  localparam int COUNT_W = 8;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // Assertions are disabled from a flop, because rst_n itself is an
  // asynchronous reset and Verilator rejects it in a synchronous role.
  logic checking_q;
  logic [COUNT_W-1:0] marked_age_q;
  logic prepare_q;
  logic [UNIT_LAT-1:0] valid_history_q;
  block_tag_t [UNIT_LAT-1:0] tag_history_q;

  // Assertion enable and ages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
      marked_age_q <= COUNT_MAX;
      prepare_q <= 1'b0;
      valid_history_q <= '0;
    end else begin
      checking_q <= 1'b1;
      prepare_q <= ctrl_cdc_prepare;
      valid_history_q <= {valid_history_q[UNIT_LAT-2:0], fe_cdc_valid};
      if (fe_cdc_valid && fe_cdc_tag.commit) begin
        marked_age_q <= '0;
      end else if (marked_age_q != COUNT_MAX) begin
        marked_age_q <= marked_age_q + 1'b1;
      end
    end
  end

  // Tag history
  always_ff @(posedge clk) begin
    tag_history_q <= {tag_history_q[UNIT_LAT-2:0], fe_cdc_tag};
  end

  // Own view of the scan. Every marked block with scan_start begins one, and the latest start
  // alone can report, so an abandoned scan never reaches its reporting block.
  logic start_block;
  logic report_block;
  logic own_running_q;
  int   own_count_q;
  int   own_report_q;
  logic started_expected_q;
  logic done_expected_q;

  assign start_block  = fe_cdc_valid && fe_cdc_tag.commit && cfg_scan_start;
  assign report_block = fe_cdc_valid && own_running_q && (own_count_q == own_report_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_running_q <= 1'b0;
      own_count_q <= 0;
      own_report_q <= 0;
      started_expected_q <= 1'b0;
      done_expected_q <= 1'b0;
    end else begin
      started_expected_q <= start_block;
      done_expected_q <= report_block;
      if (start_block) begin
        own_running_q <= 1'b1;
        own_count_q   <= 1;
        own_report_q  <= ((cfg_scan_blocks == '0) ? 0 : int'(cfg_scan_blocks) - 1) + SCAN_WAIT;
      end else if (report_block) begin
        own_running_q <= 1'b0;
      end else if (fe_cdc_valid && own_running_q) begin
        own_count_q <= own_count_q + 1;
      end
    end
  end

  // Mark only with full bank
  a_marked_during_fill :
  assert property (@(posedge clk) disable iff (!checking_q)
      !(fe_cdc_valid && fe_cdc_tag.commit && !cdc_ctrl_status.bank_ready));

  // No fill under pending reads
  a_prepare_after_mark :
  assert property (@(posedge clk) disable iff (!checking_q)
      !(ctrl_cdc_prepare && (marked_age_q <= COUNT_W'(FORWARD_LAT))));

  a_write_idle_bank :
  assert property (@(posedge clk) disable iff (!checking_q)
      !((write_row != '0) && (write_bank == bank_active_q)));

  a_write_one_row :
  assert property (@(posedge clk) disable iff (!checking_q) $onehot0(write_row));

  a_prepare_clears_ready :
  assert property (@(posedge clk) disable iff (!checking_q)
      !(prepare_q && cdc_ctrl_status.bank_ready));

  // Output and tone latencies
  a_output_valid :
  assert property (@(posedge clk) disable iff (!checking_q)
      cdc_tr_valid == valid_history_q[UNIT_LAT-1]);

  a_output_tag :
  assert property (@(posedge clk) disable iff (!checking_q)
      !cdc_tr_valid || (cdc_tr_tag == tag_history_q[UNIT_LAT-1]));

  a_tone_valid :
  assert property (@(posedge clk) disable iff (!checking_q)
      cdc_tr_tone.valid == valid_history_q[TONE_LAT-1]);

  a_tone_seq :
  assert property (@(posedge clk) disable iff (!checking_q)
      !cdc_tr_tone.valid || (cdc_tr_tone.seq == tag_history_q[TONE_LAT-1].seq));

  a_polarization_valids :
  assert property (@(posedge clk) disable iff (!checking_q)
      (forward_valid == forward_valid_y) && (inverse_valid == inverse_valid_y));

  a_output_known :
  assert property (@(posedge clk) disable iff (!checking_q) !cdc_tr_valid || !$isunknown(
      {cdc_tr_block, cdc_tr_tag}
  ));

  a_tone_known :
  assert property (@(posedge clk) disable iff (!checking_q) !cdc_tr_tone.valid || !$isunknown(
      cdc_tr_tone
  ));

  // Start rule and reports
  a_scan_start_taken :
  assert property (@(posedge clk) disable iff (!checking_q) scan_start == start_block);

  a_scan_report_own :
  assert property (@(posedge clk) disable iff (!checking_q) scan_report == report_block);

  a_scan_started_pulse :
  assert property (@(posedge clk) disable iff (!checking_q)
      cdc_ctrl_status.scan_started == started_expected_q);

  a_scan_done_after_own_start :
  assert property (@(posedge clk) disable iff (!checking_q)
      cdc_ctrl_status.scan_done == done_expected_q);

  // Scan result in time
  a_scan_result_in_time :
  assert property (@(posedge clk) disable iff (!checking_q) !(scan_report && scan_pending));

  // Rows shared, never overlapping
  a_scan_rows_shared :
  assert property (@(posedge clk) disable iff (!checking_q) !(scan_accumulate && scan_issue));

  a_scan_result_in_range :
  assert property (@(posedge clk) disable iff (!checking_q)
      scan_result_ready |-> (scan_pass_beta >= scan_low) && (scan_pass_beta <= scan_high));

  a_scan_done_pulse :
  assert property (@(posedge clk) disable iff (!checking_q)
      cdc_ctrl_status.scan_done |=> !cdc_ctrl_status.scan_done);

  a_scan_beta_held :
  assert property (@(posedge clk) disable iff (!checking_q) !cdc_ctrl_status.scan_done |-> $stable(
      cdc_ctrl_status.scan_beta
  ));

  a_scan_known :
  assert property (@(posedge clk) disable iff (!checking_q) !$isunknown(
      {cdc_ctrl_status.scan_started, cdc_ctrl_status.scan_done}
  ) && (!cdc_ctrl_status.scan_done || !$isunknown(
      cdc_ctrl_status.scan_beta
  )));

endmodule

// Checker binding
bind fd_cdc fd_cdc_checker u_cdc_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .fe_cdc_valid     (fe_cdc_valid),
    .fe_cdc_tag       (fe_cdc_tag),
    .cfg_scan_start   (ctrl_cdc_cfg.scan_start),
    .cfg_scan_blocks  (ctrl_cdc_cfg.scan_blocks),
    .ctrl_cdc_prepare (ctrl_cdc_prepare),
    .cdc_tr_valid     (cdc_tr_valid),
    .cdc_tr_block     (cdc_tr_block),
    .cdc_tr_tag       (cdc_tr_tag),
    .cdc_tr_tone      (cdc_tr_tone),
    .cdc_ctrl_status  (cdc_ctrl_status),
    .forward_valid    (forward_valid),
    .forward_valid_y  (forward_valid_y),
    .inverse_valid    (inverse_valid),
    .inverse_valid_y  (inverse_valid_y),
    .bank_active_q    (bank_active_q),
    .write_bank       (write_bank),
    .write_row        (write_row),
    .scan_start       (u_scan.start_now),
    .scan_report      (u_scan.report_now),
    .scan_pending     (u_scan.pending_q),
    .scan_accumulate  (u_scan.accumulate_now),
    .scan_issue       (u_scan.issue),
    .scan_result_ready(u_scan.result_ready),
    .scan_pass_beta   (u_scan.pass_beta),
    .scan_low         (u_scan.range_q.low),
    .scan_high        (u_scan.range_q.high)
);
