// Resets during acquisition and APB writes that meet a sequencer commit, included after tb_top_acq

  import "DPI-C" function longint fd_top_dpi_commit_done_cycle();
  import "DPI-C" function int fd_top_dpi_commit_state();
  import "DPI-C" function int fd_top_dpi_acq_requested();
  import "DPI-C" function longint fd_top_dpi_same_header_cycle();

  localparam logic [11:0] REG_RESETS_FE_POWER_TARGET = 12'h10C;
  localparam logic [11:0] REG_RESETS_FOE_COMMAND = 12'h210;
  localparam logic [11:0] REG_RESETS_ACQ_LIMIT_TIMING = 12'h0A8;
  localparam logic [11:0] REG_RESETS_ACQ_LIMIT_CMA = 12'h0AC;
  localparam int ACQ_RESETS_TIMING = 3;
  localparam int ACQ_RESETS_CMA = 4;

  // Soft reset in mid-acquisition: the sequencer waits in DETECT with its count at 0 until the
  // end of the write that clears the bit, and a read in the very next cycle sees it there
  task automatic acq_soft_reset_pulse();
    apb_write(REG_CONTROL, 32'h1);
    acq_soft_reset_release(ACQ_DETECT);
  endtask

  // The rest of a soft reset once the write that sets it is done, with the sequencer in step
  // (DETECT, or OFF while HOLD is set) until the release
  task automatic acq_soft_reset_release(input int step);
    logic [31:0] data;
    longint release_cycle;
    e2e_active = 1'b0;
    adc_accepting = 1'b0;
    apb_idle(40);
    apb_read(REG_STATUS, data);
    check(data[ST_SOFT_RESET] && !data[ST_BUSY] && data[11:8] == 4'(step), $sformatf(
          "STATUS during the soft reset: 0x%08x", data));
    acq_read_status(data);
    check(data == 32'(step), $sformatf("%s with no count during the soft reset: 0x%08x",
                                       acq_step_name[step], data));
    check(fec_valid !== 1'b1, "no FEC word during the soft reset");
    adc_queue.delete();
    adc_accept_cycle.delete();
    fd_top_dpi_datapath_reset();

    // Release, then a read whose setup phase is the next cycle
    apb_idle_percent = 0;
    apb_write(REG_CONTROL, 32'h0);
    release_cycle = apb_last_access_cycle;
    acq_read_status(data);
    check(apb_last_access_cycle == release_cycle + 2, $sformatf(
          "read right after the release: access phase in cycle %0d, release in %0d",
          apb_last_access_cycle, release_cycle));
    check(data == 32'(step), $sformatf("%s with no count after the release: 0x%08x",
                                       acq_step_name[step], data));
    apb_idle_percent = 30;
    apb_idle(4);
    e2e_start();
  endtask

  // rst_n pulse in mid-acquisition, with a read whose setup phase is the first cycle after
  // control's synchronized reset ends
  task automatic acq_pin_reset_pulse();
    logic [31:0] data;
    e2e_active = 1'b0;
    reset_slice(2 + int'($urandom_range(3)));
    repeat (2) @(negedge clk);
    acq_read_status(data);
    check(data == 32'h1, $sformatf("DETECT with no count after rst_n: 0x%08x", data));
    acq_check_restarts(0, 0);
    apb_idle(4);
    e2e_start();
  endtask

  // Resets in the steps named by the digits of +reset_steps, each a random number of blocks into
  // its step, then lock from the last release unless +reset_lock=0
  task automatic acq_reset_test(input bit pin);
    string steps;
    int lock;
    bit reached;
    bit locked;
    longint release_symbols;
    int release_entry;
    acq_arguments();
    if (!$value$plusargs("reset_steps=%s", steps)) steps = "256";
    if (!$value$plusargs("reset_lock=%d", lock)) lock = 1;
    watchdog_limit = cycle + longint'(steps.len() + 2) * 2 * ACQ_LOCK_SYMBOLS / LANES;
    acq_start(acq_beta, acq_frequency, acq_theta, acq_dgd, acq_ppm);
    for (int i = 0; i < steps.len(); i++) begin
      int step;
      int delay;
      step = int'(steps[i]) - 48;
      acq_wait_step(step, cycle + 2 * ACQ_LOCK_SYMBOLS / LANES, reached);
      check(reached, $sformatf("the sequencer reaches %s", acq_step_name[step]));
      if (!reached) return;
      delay = int'($urandom_range(400, 16));
      apb_idle(delay);
      $display("acq: %s in %s, %0d cycles after it was seen, model step %s", pin ? "rst_n" :
                   "soft reset", acq_step_name[step], delay,
               acq_step_name[fd_top_dpi_acq_status() & 'hF]);
      // The soft reset leaves loss of signal as it was, so SCAN can be entered before the pulse
      // task returns
      release_entry = acq_log.size();
      if (pin) acq_pin_reset_pulse();
      else acq_soft_reset_pulse();
    end
    release_symbols = fd_channel_tx_symbols();
    if (lock != 0) begin
      acq_lock_and_track(12.0, 2, release_symbols, locked, release_entry);
    end else begin
      // The first steps again after the last release, each commit checked as it starts
      acq_wait_step(ACQ_SEARCH, cycle + ACQ_LOCK_SYMBOLS / LANES, reached);
      check(reached, "the sequencer reaches SEARCH after the last release");
    end
    acq_check_restarts(0, 0);
    check(acq_prepare_failures == 0 && acq_done_failures == 0, $sformatf(
          "%0d commit starts and %0d commit ends differ from the model", acq_prepare_failures,
          acq_done_failures));
    e2e_active = 1'b0;
  endtask

  // A software commit kept running across the end of a step, so that the next step's commit
  // waits for it and its copy cycle is known ahead, then a write whose access phase is that copy
  // cycle. Returns the copy cycle.
  task automatic acq_write_at_copy(input int from_step, input logic [11:0] limit_register,
                                   input logic [11:0] address, input logic [31:0] data,
                                   output longint copy_cycle);
    logic [31:0] status;
    logic [31:0] limit;
    bit reached;
    int error;
    copy_cycle = -1;
    acq_wait_step(from_step, cycle + ACQ_LOCK_SYMBOLS / LANES, reached);
    check(reached, $sformatf("the sequencer reaches %s", acq_step_name[from_step]));
    if (!reached) return;
    limit = 32'(fd_top_dpi_shadow(int'(limit_register)));
    while ((fd_top_dpi_acq_status() & 'hF) == from_step &&
           (fd_top_dpi_acq_status() >> 8) + 300 < int'(limit))
      apb_idle(16);

    // Commits back to back: a GO whenever none is pending. The next step writes its fields at
    // the end of its entry cycle, so no request shows in that cycle yet.
    while (1) begin
      int step;
      bit entry;
      @(negedge clk);
      #3ps;
      step = fd_top_dpi_acq_status() & 'hF;
      entry = acq_history.exists(cycle - 1) && (acq_history[cycle-1] & 'hF) == from_step;
      if (step == from_step + 1 && fd_top_dpi_acq_requested() != 0 &&
          fd_top_dpi_commit_done_cycle() >= cycle + 2) begin
        copy_cycle = fd_top_dpi_commit_done_cycle() + 1;
        break;
      end
      if (step != from_step && step != from_step + 1) break;
      if (step == from_step + 1 && fd_top_dpi_acq_requested() == 0 && !entry) break;
      status = 32'(fd_top_dpi_read(int'(REG_STATUS), error));
      if (step == from_step && !status[ST_PENDING]) apb_write(REG_COMMIT, 32'h1);
    end
    check(copy_cycle >= 0, $sformatf(
          "the commit of %s waits behind a software commit", acq_step_name[from_step + 1]));
    if (copy_cycle < 0) return;

    repeat (int'(copy_cycle - 1 - cycle)) @(negedge clk);
    apb_write(address, data);
    check(apb_last_access_cycle == copy_cycle, $sformatf(
          "write 0x%03x in cycle %0d, the copy of %s's commit in cycle %0d", address,
          apb_last_access_cycle, acq_step_name[from_step + 1], copy_cycle));
    $display("acq: write 0x%03x = 0x%08x in the copy cycle %0d of %s's commit", address, data,
             copy_cycle, acq_step_name[from_step + 1]);
  endtask

  // Writes in the copy cycle of two sequencer commits. The copy takes the shadows as they were
  // before the write, the write stays in the shadow for the next commit, and a one-shot field the
  // sequencer set is copied even when the write clears it in the shadow.
  task automatic acq_write_copy_test();
    logic [31:0] data;
    longint copy_cycle;
    int starts;
    int target;
    bit reached;
    acq_arguments();
    watchdog_limit = cycle + 2 * ACQ_LOCK_SYMBOLS / LANES;
    acq_start(acq_beta, acq_frequency, acq_theta, acq_dgd, acq_ppm);

    // A new power target in the copy cycle of CMA's commit lands with SEARCH's commit
    target = fd_top_dpi_shadow(int'(REG_RESETS_FE_POWER_TARGET)) - 'h4000;
    acq_write_at_copy(ACQ_RESETS_TIMING, REG_RESETS_ACQ_LIMIT_TIMING, REG_RESETS_FE_POWER_TARGET,
                      32'(target), copy_cycle);
    apb_read_check(REG_RESETS_FE_POWER_TARGET);
    check(fd_top_dpi_active(int'(REG_RESETS_FE_POWER_TARGET)) != target, $sformatf(
          "the power target written in the copy cycle waits for the next commit, active 0x%08x",
          fd_top_dpi_active(int'(REG_RESETS_FE_POWER_TARGET))));

    // FOE_COMMAND cleared in the copy cycle of SEARCH's commit: the search starts all the same
    starts = fd_top_dpi_search_starts();
    acq_write_at_copy(ACQ_RESETS_CMA, REG_RESETS_ACQ_LIMIT_CMA, REG_RESETS_FOE_COMMAND, 32'h0,
                      copy_cycle);
    apb_read_check(REG_RESETS_FOE_COMMAND);
    check(fd_top_dpi_active(int'(REG_RESETS_FE_POWER_TARGET)) == target, $sformatf(
          "SEARCH's commit carries the power target, active 0x%08x",
          fd_top_dpi_active(int'(REG_RESETS_FE_POWER_TARGET))));
    acq_wait_step(ACQ_FRAME, cycle + ACQ_LOCK_SYMBOLS / LANES, reached);
    check(reached, "the search ends and the sequencer reaches FRAME");
    check(fd_top_dpi_search_starts() == starts + 1, $sformatf(
          "one search from SEARCH's commit, %0d started", fd_top_dpi_search_starts() - starts));
    check(acq_prepare_failures == 0 && acq_done_failures == 0, $sformatf(
          "%0d commit starts and %0d commit ends differ from the model", acq_prepare_failures,
          acq_done_failures));
    e2e_active = 1'b0;
  endtask

  // A COMMIT.GO whose access phase is offset cycles before the cycle in which control sees the
  // next same-header report (after it, for a negative offset). Returns 0 when no report came or
  // a commit was running.
  task automatic reload_meet(input int offset, input longint limit, output bit met);
    longint seen_cycle;
    longint go_cycle;
    met = 1'b0;
    seen_cycle = -1;
    while (cycle < limit) begin
      @(negedge clk);
      #3ps;
      seen_cycle = fd_top_dpi_same_header_cycle();
      if (seen_cycle >= 0) break;
    end
    if (seen_cycle < 0) return;
    go_cycle = seen_cycle - longint'(offset);
    check(go_cycle >= cycle + 1, $sformatf("report seen in cycle %0d leaves time for a GO %0d before",
                                           seen_cycle, offset));
    if (ctrl_cycle_on) begin
      check(fd_top_dpi_commit_state() == 1, "no commit running when the report is made");
      if (fd_top_dpi_commit_state() != 1) return;
    end else begin
      logic [31:0] data;
      apb_read(REG_STATUS, data);
      check(!data[ST_BUSY], "no commit running when the report is made");
      if (data[ST_BUSY]) return;
    end
    if (go_cycle < cycle + 1) return;
    repeat (int'(go_cycle - 1 - cycle)) @(negedge clk);
    apb_write(REG_COMMIT, 32'h1);
    fd_top_dpi_commit_copy(0);
    check(apb_last_access_cycle == go_cycle, $sformatf("GO in cycle %0d, planned for %0d",
                                                       apb_last_access_cycle, go_cycle));
    $display("e2e: GO in cycle %0d, same-header report seen in cycle %0d", apb_last_access_cycle,
             seen_cycle);
    met = 1'b1;
  endtask

  // Copy cycle of the next commit while one runs and a request waits, found once control sees
  // the running commit's end ahead. With go set, a COMMIT.GO is written whenever nothing waits,
  // so a request of the sequencer always queues behind a software commit.
  task automatic acq_next_copy(input bit go, input bit sequencer, input longint limit,
                               output longint copy_cycle);
    logic [31:0] status;
    int error;
    copy_cycle = -1;
    while (cycle < limit) begin
      bit waiting;
      @(negedge clk);
      #3ps;
      status = 32'(fd_top_dpi_read(int'(REG_STATUS), error));
      waiting = sequencer ? fd_top_dpi_acq_requested() != 0 : status[ST_PENDING];
      if (waiting && fd_top_dpi_commit_done_cycle() >= cycle + 3) begin
        copy_cycle = fd_top_dpi_commit_done_cycle() + 1;
        break;
      end
      if (go && !status[ST_PENDING] && fd_top_dpi_acq_requested() == 0)
        apb_write(REG_COMMIT, 32'h1);
    end
  endtask

  // A soft reset whose write has its access phase offset cycles after the copy cycle of a
  // waiting commit. From the cycle of the copy on, the soft reset cancels the commit and its
  // request stays pending. One cycle later the commit has copied and is ended. Returns the
  // model's active power target during the soft reset.
  task automatic soft_reset_at_copy(input int offset, input int step, input longint copy_cycle,
                                    input string what, output int active_power_target);
    logic [31:0] data;
    logic [31:0] expected;
    int error;
    repeat (int'(copy_cycle + longint'(offset) - 1 - cycle)) @(negedge clk);
    apb_write(REG_CONTROL, 32'h1);
    check(apb_last_access_cycle == copy_cycle + longint'(offset), $sformatf(
          "soft reset in cycle %0d, %0d after the copy cycle %0d of %s", apb_last_access_cycle,
          offset, copy_cycle, what));
    $display("acq: soft reset %0d cycles after the copy cycle %0d of %s", offset, copy_cycle,
             what);
    apb_read(REG_STATUS, data);
    expected = 32'(fd_top_dpi_read(int'(REG_STATUS), error));
    check(data[ST_PENDING] == (offset <= 0), $sformatf(
          "%s %s by a soft reset %0d cycles after its copy cycle: STATUS 0x%08x", what,
          offset <= 0 ? "kept pending" : "copied and ended", offset, data));
    check(data[ST_PENDING] == expected[ST_PENDING], $sformatf(
          "COMMIT_PENDING %0b, the model gives %0b", data[ST_PENDING], expected[ST_PENDING]));
    active_power_target = fd_top_dpi_active(int'(REG_RESETS_FE_POWER_TARGET));
    acq_soft_reset_release(step);
  endtask

  // Commits that meet the write setting the soft reset: a software commit waiting behind
  // another with the sequencer held, then a commit of the sequencer waiting behind a software
  // commit, each with the write one cycle before, in and one cycle after the copy cycle. Every
  // prepare pulse and commit end is compared with the model.
  task automatic acq_soft_reset_copy_test();
    logic [31:0] base;
    logic [31:0] previous;
    logic [31:0] target;
    longint copy_cycle;
    int active;
    bit reached;
    acq_arguments();
    watchdog_limit = cycle + 2 * ACQ_LOCK_SYMBOLS / LANES;
    acq_start(acq_beta, acq_frequency, acq_theta, acq_dgd, acq_ppm);
    apb_write(REG_ACQ_CONTROL, 32'h1);
    base = 32'(fd_top_dpi_shadow(int'(REG_RESETS_FE_POWER_TARGET)));
    for (int offset = -1; offset <= 1; offset++) begin
      wait_status_bit(ST_BUSY, 1'b0, 8 * FRAME_LEN / LANES, reached);
      check(reached, "no commit running before the software commits");
      previous = 32'(fd_top_dpi_active(int'(REG_RESETS_FE_POWER_TARGET)));
      target = base - 32'((offset + 2) * 'h1000);
      apb_write(REG_COMMIT, 32'h1);
      apb_write(REG_RESETS_FE_POWER_TARGET, target);
      apb_write(REG_COMMIT, 32'h1);
      acq_next_copy(1'b0, 1'b0, cycle + 8 * FRAME_LEN / LANES, copy_cycle);
      check(copy_cycle >= 0, "a COMMIT.GO waits behind a running commit");
      if (copy_cycle < 0) return;
      soft_reset_at_copy(offset, 0, copy_cycle, "a waiting COMMIT.GO", active);
      check(active == int'(offset <= 0 ? previous : target), $sformatf(
            "active power target 0x%08x during the soft reset, 0x%08x before and 0x%08x written",
            active, previous, target));
      wait_status_bit(ST_PENDING, 1'b0, 8 * FRAME_LEN / LANES, reached);
      check(reached, "the pending request runs after the automatic commit");
      wait_status_bit(ST_BUSY, 1'b0, 8 * FRAME_LEN / LANES, reached);
      check(reached && fd_top_dpi_active(int'(REG_RESETS_FE_POWER_TARGET)) == int'(target),
            $sformatf("active power target 0x%08x after the release, 0x%08x written",
                      fd_top_dpi_active(int'(REG_RESETS_FE_POWER_TARGET)), target));
    end

    // The sequencer from DETECT, its requests queued behind software commits
    apb_write(REG_ACQ_CONTROL, 32'h0);
    for (int offset = -1; offset <= 1; offset++) begin
      acq_next_copy(1'b1, 1'b1, cycle + ACQ_LOCK_SYMBOLS / LANES, copy_cycle);
      check(copy_cycle >= 0, "a sequencer commit waits behind a running commit");
      if (copy_cycle < 0) return;
      soft_reset_at_copy(offset, ACQ_DETECT, copy_cycle, $sformatf(
                         "a commit of %s", acq_step_name[fd_top_dpi_acq_status() & 'hF]), active);
    end
    acq_wait_step(ACQ_SEARCH, cycle + ACQ_LOCK_SYMBOLS / LANES, reached);
    check(reached, "the sequencer reaches SEARCH after the last release");
    acq_check_restarts(0, 0);
    check(acq_prepare_failures == 0 && acq_done_failures == 0, $sformatf(
          "%0d commit starts and %0d commit ends differ from the model", acq_prepare_failures,
          acq_done_failures));
    e2e_active = 1'b0;
  endtask

  task automatic acq_resets_run(input string name, output bit known);
    known = 1'b1;
    case (name)
      "acq_soft_reset": acq_reset_test(1'b0);
      "acq_pin_reset": acq_reset_test(1'b1);
      "acq_write_copy": acq_write_copy_test();
      "acq_soft_reset_copy": acq_soft_reset_copy_test();
      default: known = 1'b0;
    endcase
  endtask
