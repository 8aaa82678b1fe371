// Commit sequencer. A commit copies the shadows into the active set, has the
// dispersion compensator fill its idle bank, and then has the front end mark
// the next block it accepts, and it stays busy until the demapper reports the
// marker. A later request waits as one pending flag, and after either reset the
// active set is committed once by itself. Same-header reports and scan results
// wait in their own flags for the next commit, which sets the equalizer's
// reload or loads the scanned beta.

module fd_ctrl_commit
  import fd_ctrl_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          regs_commit_go,
    input  logic          regs_commit_soft_reset_d,
    input  logic          cdc_commit_bank_ready,
    input  logic          fe_commit_marked,
    input  logic          dm_commit_done,
    input  logic          fs_commit_same_header,
    input  logic          cdc_commit_scan_done,
    input  logic          acq_commit_request,
    output logic          commit_cfg_copy,
    output logic          commit_cfg_finish,
    output logic          commit_cfg_reload,
    output logic          commit_cfg_scan,
    output commit_state_e commit_state,
    output logic          commit_regs_busy,
    output logic          commit_regs_pending,
    output logic          commit_regs_reload_pending,
    output logic          commit_regs_scan_pending,
    output logic          ctrl_cdc_prepare,
    output logic          ctrl_fe_commit
);

  // Sequencer state
  commit_state_e state_q;
  commit_state_e state_d;
  logic [SEQUENCE_COUNT_W-1:0] count_q;
  logic [SEQUENCE_COUNT_W-1:0] count_d;
  logic pending_q;
  logic pending_d;
  logic reload_q;
  logic reload_d;
  logic scan_q;
  logic scan_d;
  logic start;
  logic prepare_q;
  logic fe_commit_d;
  logic fe_commit_q;

  // Sequencer next state
  always_comb begin
    state_d = state_q;
    count_d = count_q;
    pending_d = pending_q | regs_commit_go;
    start = 1'b0;
    commit_cfg_copy = 1'b0;
    commit_cfg_finish = 1'b0;
    fe_commit_d = 1'b0;

    // Soft reset ends any commit, also one due to start now, and keeps a pending request.
    if (regs_commit_soft_reset_d) begin
      state_d = COMMIT_HOLD;
      count_d = '0;
    end else begin
      unique case (state_q)
        COMMIT_HOLD: begin
          state_d = COMMIT_START;
          count_d = '0;
        end

        COMMIT_START: begin
          if (count_q == SEQUENCE_COUNT_W'(START_CYCLES - 1)) begin
            state_d = COMMIT_PREPARE;
            count_d = '0;
            start   = 1'b1;
          end else begin
            count_d = count_q + 1'b1;
          end
        end

        // A commit started by the request flags alone keeps the active set,
        // like the automatic one.
        COMMIT_IDLE: begin
          if (regs_commit_go | pending_q | reload_q | scan_q) begin
            state_d = COMMIT_PREPARE;
            count_d = '0;
            pending_d = 1'b0;
            start = 1'b1;
            commit_cfg_copy = regs_commit_go | pending_q;
          end
        end

        // The bank-ready bit still shows the old bank for a few cycles after
        // the prepare pulse, so it is ignored until the guard count has run out.
        COMMIT_PREPARE: begin
          if (count_q != SEQUENCE_COUNT_W'(PREPARE_GUARD_CYCLES)) begin
            count_d = count_q + 1'b1;
          end else if (cdc_commit_bank_ready) begin
            state_d = COMMIT_ARMED;
            fe_commit_d = 1'b1;
          end
        end

        COMMIT_ARMED: begin
          if (fe_commit_marked) begin
            state_d = COMMIT_MARKED;
          end
        end

        COMMIT_MARKED: begin
          if (dm_commit_done) begin
            state_d = COMMIT_IDLE;
            commit_cfg_finish = 1'b1;
          end
        end

        default: begin
          state_d = COMMIT_HOLD;
          count_d = '0;
        end
      endcase
    end

    // The sequencer writes the shadows at this edge, so its request can only wait.
    pending_d = pending_d | acq_commit_request;
  end

  // Same-header reload request
  assign commit_cfg_reload = start & reload_q;
  assign reload_d = ~regs_commit_soft_reset_d
                    & ((reload_q & ~commit_cfg_reload) | fs_commit_same_header);

  // Dispersion scan result
  assign commit_cfg_scan = start & scan_q;
  assign scan_d = ~regs_commit_soft_reset_d & ((scan_q & ~commit_cfg_scan) | cdc_commit_scan_done);

  // Sequencer registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= COMMIT_START;
      count_q <= '0;
      pending_q <= 1'b0;
      reload_q <= 1'b0;
      scan_q <= 1'b0;
      prepare_q <= 1'b0;
      fe_commit_q <= 1'b0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      pending_q <= pending_d;
      reload_q <= reload_d;
      scan_q <= scan_d;
      prepare_q <= start;
      fe_commit_q <= fe_commit_d;
    end
  end

  // Output assignments
  assign commit_state = state_q;
  assign commit_regs_busy = (state_q == COMMIT_START) | (state_q == COMMIT_PREPARE)
                            | (state_q == COMMIT_ARMED) | (state_q == COMMIT_MARKED);
  assign commit_regs_pending = pending_q;
  assign commit_regs_reload_pending = reload_q;
  assign commit_regs_scan_pending = scan_q;
  assign ctrl_cdc_prepare = prepare_q;
  assign ctrl_fe_commit = fe_commit_q;

endmodule
