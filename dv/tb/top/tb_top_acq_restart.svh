// Loss of signal while a scan or search runs, included after tb_top_acq_resets

  localparam longint RESTART_FFT_N = 4 * LANES;
  localparam logic [11:0] REG_RESTART_LIMIT_TIMING = 12'h0A8;
  localparam logic [11:0] REG_RESTART_LIMIT_CMA = 12'h0AC;
  localparam logic [11:0] REG_RESTART_SCAN_BLOCKS = 12'h144;
  localparam logic [11:0] REG_RESTART_FREQ_BASE = 12'h200;
  localparam logic [11:0] REG_RESTART_LIMIT_PILOT = 12'h0B8;
  localparam logic [11:0] REG_RESTART_LIMIT_RDE = 12'h0BC;
  localparam int ACQ_RESTART_TIMING = 3;
  localparam int ACQ_RESTART_PILOT = 7;

  import "DPI-C" function int fd_top_dpi_acq_timeout_blocks();

  // Silence from the block accepted in this cycle on. The channel has driven this cycle's block
  // already, so it is cleared at the port and in the model's queue as well.
  task automatic restart_silence_now();
    adc_block_t block;
    e2e_silent = 1'b1;
    if (adc_valid !== 1'b1) return;
    block.xi = '0;
    block.xq = '0;
    block.yi = '0;
    block.yq = '0;
    adc_xi = block.xi;
    adc_xq = block.xq;
    adc_yi = block.yi;
    adc_yq = block.yq;
    if (adc_accept_cycle.size() > 0 && adc_accept_cycle[adc_accept_cycle.size()-1] == cycle)
      adc_queue[adc_queue.size()-1] = block;
  endtask

  // Waits for the first cycle that shows a step other than step; returns it, that cycle being
  // the new step's entry cycle
  task automatic restart_wait_change(input int step, input longint limit, output int next);
    next = step;
    while (cycle < limit && next == step) begin
      @(negedge clk);
      #3ps;
      next = fd_top_dpi_acq_status() & 'hF;
    end
  endtask

  // Waits for the entry of a step, which must come without a restart on the way
  task automatic restart_wait_step(input int step, input longint limit, output bit reached);
    int now_step;
    int next;
    now_step = fd_top_dpi_acq_status() & 'hF;
    while (now_step != step && cycle < limit) begin
      restart_wait_change(now_step, limit, next);
      check(next == now_step + 1 || next == step, $sformatf(
            "%s leads to %s on the way to %s", acq_step_name[now_step], acq_step_name[next],
            acq_step_name[step]));
      if (next != now_step + 1 && next != step) break;
      now_step = next;
    end
    reached = now_step == step;
    check(reached, $sformatf("the sequencer reaches %s", acq_step_name[step]));
  endtask

  // QPSK at 20 dB with a dispersion of up to 6 samples across the band. A dispersion beta
  // spreads a pulse over 2·|beta|·FFT_N² / 2^32 samples.
  function automatic real restart_beta();
    real samples;
    samples = real'(int'($urandom_range(12000)) - 6000) / 1000.0;
    return samples * 2147483648.0 / real'(RESTART_FFT_N * RESTART_FFT_N);
  endfunction

  // Silent input until the automatic commit has finished, then the channel, so the sequencer
  // leaves DETECT on the channel's first blocks
  task automatic restart_start(input real beta, input real frequency, input real ppm = 20.0);
    logic [31:0] data;
    bit reached;
    acq_read_status(data);
    check(data == 32'h1, $sformatf("the sequencer waits in DETECT after rst_n: 0x%08x", data));
    acq_channel(20.0, beta, frequency, 0.4, 0.0, ppm);
    e2e_silent = 1'b1;
    e2e_start();
    wait_status_bit(ST_BUSY, 1'b0, 4000, reached);
    check(reached, "the automatic commit finishes");
    e2e_silent = 1'b0;
  endtask

  // Loss of signal from SCAN's entry cycle on, so the scan of SCAN's commit accumulates silence
  // and still runs when the next pass's commit starts its own scan
  task automatic restart_scan_test();
    logic [31:0] data;
    real beta;
    longint seen;
    int next;
    int delay;
    bit reached;
    watchdog_limit = cycle + 100000;
    beta = restart_beta();
    apb_write(REG_RESTART_LIMIT_TIMING, 32'd100);
    restart_start(beta, 0.02);

    restart_wait_change(ACQ_DETECT, watchdog_limit, next);
    check(next == ACQ_SCAN, $sformatf("DETECT leads to SCAN, not %s", acq_step_name[next]));
    restart_silence_now();
    $display("acq: silence from SCAN's entry cycle %0d", cycle);
    restart_wait_change(ACQ_SCAN, watchdog_limit, next);
    check(next == ACQ_DETECT, $sformatf("loss of signal sends SCAN to DETECT, not %s",
                                        acq_step_name[next]));

    // The signal returns within a few cycles of the restart
    delay = int'($urandom_range(60));
    repeat (delay) @(negedge clk);
    e2e_silent = 1'b0;
    $display("acq: signal again %0d cycles after the restart, at cycle %0d", delay, cycle);
    restart_wait_change(ACQ_DETECT, watchdog_limit, next);
    check(next == ACQ_SCAN, $sformatf("DETECT leads to SCAN again, not %s", acq_step_name[next]));
    restart_wait_change(ACQ_SCAN, watchdog_limit, next);
    check(next == ACQ_RESTART_TIMING, $sformatf("SCAN leads to TIMING, not %s",
                                                acq_step_name[next]));

    // The scan of this pass, applied when SCAN ends
    apb_read_check(REG_CDC_BETA);
    apb_read(REG_CDC_BETA, data);
    seen = longint'(signed'(data));
    $display("acq: CDC_BETA %0d when SCAN ends, channel %.0f, target %0d", seen, beta, SCAN_TARGET);
    check(real'(seen) - beta <= real'(SCAN_TARGET) && beta - real'(seen) <= real'(SCAN_TARGET),
          $sformatf("CDC_BETA %0d within %0d of the channel's %.0f when SCAN ends", seen,
                    SCAN_TARGET, beta));
    acq_check_restarts(0, 1);
    check(acq_prepare_failures == 0 && acq_done_failures == 0, $sformatf(
          "%0d commit starts and %0d commit ends differ from the model", acq_prepare_failures,
          acq_done_failures));
    e2e_active = 1'b0;
  endtask

  // Cycle in which the next marked block, normally that of SEARCH's commit, enters the estimator
  task automatic restart_search_block0(input longint limit);
    int markers;
    markers = meet_markers;
    while (meet_markers == markers && cycle < limit) @(negedge clk);
    check(meet_markers != markers, "SEARCH's commit marks a block at the estimator");
    $display("acq: marked block at the frequency estimator in cycle %0d", meet_marker_cycle);
  endtask

  // Loss of signal while the search of SEARCH's commit runs, and the signal back on another
  // carrier offset, so the next pass's SEARCH comes while that search still runs
  task automatic restart_search_test();
    logic [31:0] data;
    real beta;
    real first_offset;
    real second_offset;
    real offset_step;
    longint offset;
    longint error;
    int next;
    int delay;
    bit reached;
    watchdog_limit = cycle + 200000;
    beta = restart_beta();
    first_offset = real'(int'($urandom_range(16000)) - 8000) / 100000.0;
    offset_step = real'($urandom_range(5000, 1000)) / 100000.0;
    second_offset = first_offset > 0.0 ? first_offset - offset_step : first_offset + offset_step;
    apb_write(REG_RESTART_LIMIT_TIMING, 32'd100);
    // A CMA dwell of 2^14 symbols at every size, short against the search, long enough that
    // the search does not run on an unconverged equalizer
    apb_write(REG_RESTART_LIMIT_CMA, 32'(16384 / LANES));
    apb_write(REG_RESTART_SCAN_BLOCKS, 32'd2);
    restart_start(beta, first_offset);

    // Silence 100 to 500 cycles into the search
    restart_wait_step(ACQ_SEARCH, watchdog_limit, reached);
    if (!reached) return;
    restart_search_block0(watchdog_limit);
    while (dut.foe_ctrl_search_busy !== 1'b1 && cycle < watchdog_limit) @(negedge clk);
    check(dut.foe_ctrl_search_busy === 1'b1, "the search of SEARCH's commit starts");
    delay = int'($urandom_range(500, 100));
    repeat (delay) @(negedge clk);
    #3ps;
    restart_silence_now();
    $display("acq: silence %0d cycles into the search, at cycle %0d", delay, cycle);
    restart_wait_change(ACQ_SEARCH, watchdog_limit, next);
    check(next == ACQ_DETECT, $sformatf("loss of signal sends SEARCH to DETECT, not %s",
                                        acq_step_name[next]));

    // The signal returns on another offset
    delay = int'($urandom_range(60));
    repeat (delay) @(negedge clk);
    fd_channel_set_freq_offset(second_offset);
    e2e_silent = 1'b0;
    $display("acq: signal again %0d cycles after the restart, offset %.5f turns per symbol, was %.5f",
             delay, second_offset, first_offset);
    restart_wait_step(ACQ_SEARCH, watchdog_limit, reached);
    if (!reached) return;
    restart_search_block0(watchdog_limit);
    restart_wait_change(ACQ_SEARCH, watchdog_limit, next);
    check(next == ACQ_FRAME, $sformatf("SEARCH leads to FRAME, not %s", acq_step_name[next]));

    // The search of this pass, copied into the base when SEARCH ends
    apb_read_check(REG_RESTART_FREQ_BASE);
    apb_read(REG_RESTART_FREQ_BASE, data);
    offset = longint'(second_offset * 4294967296.0);
    error = longint'(signed'(data)) - offset;
    $display("acq: FOE_FREQ_BASE %0d when SEARCH ends, offset %0d, before the restart %0d",
             signed'(data), offset, longint'(first_offset * 4294967296.0));
    check(error < ACQ_PULL_IN && -error < ACQ_PULL_IN, $sformatf(
          "FOE_FREQ_BASE %0d within 2^22 of the offset %0d when SEARCH ends", signed'(data),
          offset));
    acq_check_restarts(0, 1);
    check(acq_prepare_failures == 0 && acq_done_failures == 0, $sformatf(
          "%0d commit starts and %0d commit ends differ from the model", acq_prepare_failures,
          acq_done_failures));
    e2e_active = 1'b0;
  endtask

  // SCAN's block count and timeout count in the model at the end of each pass, for the log
  bit restart_scan_watch;
  int restart_scan_step;
  int restart_scan_blocks;
  int restart_scan_count;
  int restart_scan_count_max;

  always @(negedge clk) begin
    #3ps;
    if (restart_scan_watch && rst_n === 1'b1) begin
      int status;
      status = fd_top_dpi_acq_status();
      if ((status & 'hF) == ACQ_SCAN) begin
        restart_scan_blocks = status >> 8;
        restart_scan_count = fd_top_dpi_acq_timeout_blocks();
      end else if (restart_scan_step == ACQ_SCAN) begin
        $display("acq: SCAN left at cycle %0d for %s, model block count %0d, timeout count %0d",
                 cycle, acq_step_name[status&'hF], restart_scan_blocks, restart_scan_count);
        if (restart_scan_count > restart_scan_count_max)
          restart_scan_count_max = restart_scan_count;
      end
      restart_scan_step = status & 'hF;
    end
  end

  // Silence in the present step until loss of signal sends the sequencer to DETECT, then the
  // signal again 0 to 60 cycles later. The restart must add one to ACQ_RESTARTS.LOS and
  // nothing to TIMEOUTS.
  task automatic restart_loss(input logic [31:0] restarts_before, output longint return_symbols);
    logic [31:0] data;
    int step;
    int next;
    int delay;
    step = fd_top_dpi_acq_status() & 'hF;
    restart_silence_now();
    $display("acq: silence in %s at cycle %0d, ACQ_RESTARTS 0x%08x", acq_step_name[step], cycle,
             restarts_before);
    restart_wait_change(step, watchdog_limit, next);
    check(next == ACQ_DETECT, $sformatf("loss of signal sends %s to DETECT, not %s",
                                        acq_step_name[step], acq_step_name[next]));
    apb_read(REG_ACQ_RESTARTS, data);
    check(data[31:16] == restarts_before[31:16] + 16'd1 && data[15:0] == restarts_before[15:0],
          $sformatf("ACQ_RESTARTS 0x%08x after the loss, 0x%08x before it", data, restarts_before));
    delay = int'($urandom_range(60));
    repeat (delay) @(negedge clk);
    e2e_silent = 1'b0;
    return_symbols = fd_channel_tx_symbols();
    $display("acq: signal again %0d cycles after the restart, at cycle %0d", delay, cycle);
  endtask

  task automatic restart_read_restarts(output logic [31:0] restarts);
    apb_read(REG_ACQ_RESTARTS, restarts);
    check(restarts == 32'(fd_top_dpi_acq_restarts()), $sformatf(
          "ACQ_RESTARTS 0x%08x before the loss, the model gives 0x%08x", restarts,
          fd_top_dpi_acq_restarts()));
  endtask

  // No timeout since the read of ACQ_RESTARTS before the first loss
  task automatic restart_check_timeouts(input logic [31:0] restarts_first);
    logic [31:0] data;
    apb_read(REG_ACQ_RESTARTS, data);
    check(data[15:0] == restarts_first[15:0], $sformatf(
          "no timeout after the return: ACQ_RESTARTS.TIMEOUTS %0d, %0d before the loss",
          data[15:0], restarts_first[15:0]));
  endtask

  // Lock from reset, then a loss of signal shorter than a frame, so that the frame synchronizer
  // keeps its lock and every commit of the next pass waits for a frame start: in DD, or with
  // in_search early in a SEARCH that the synchronizer entered locked. The checks of the restart
  // counts and the lock time read the slice alone.
  task automatic restart_locked_test(input bit in_search, input bit short_scan);
    logic [31:0] data;
    logic [31:0] restarts;
    logic [31:0] restarts_first;
    bit in_search_after_dd;
    int delay;
    real beta;
    real frequency;
    real ppm;
    longint return_symbols;
    longint lock_symbols;
    bit reached;
    watchdog_limit = cycle + 4 * ACQ_LOCK_SYMBOLS / LANES;
    in_search_after_dd = 1'b0;
    beta = restart_beta();
    // Within ±0.005 turn per symbol a header still correlates before the search has landed
    frequency = real'(int'($urandom_range(4000)) - 2000) / (in_search ? 400000.0 : 100000.0);
    ppm = real'(int'($urandom_range(2000)) - 1000) / 100.0;
    apb_write(REG_RESTART_LIMIT_TIMING, 32'd100);
    apb_write(REG_RESTART_LIMIT_CMA, 32'd2048);
    apb_write(REG_RESTART_LIMIT_PILOT, 32'd120);
    apb_write(REG_RESTART_LIMIT_RDE, 32'd150);
    if (in_search) apb_write(REG_RESTART_SCAN_BLOCKS, 32'd2);
    // SCAN's timeout count stays below the 400 blocks of its own scan (N + SCAN_WAIT), and
    // 768 blocks lie 1.9 times above that and below the frame of 1,024 blocks at LANES = 16
    // that the commit applying the scan waits for alone while the synchronizer is locked.
    if (short_scan) apb_write(REG_ACQ_LIMIT_SCAN, 32'd768);
    restart_scan_watch = 1'b1;
    restart_start(beta, frequency, ppm);

    // Loss of signal at a random point of a frame in DD. In the search case a pass that reaches
    // SEARCH unlocked goes on to DD and loses the signal there first, because the synchronizer
    // then stays locked through the next pass's CMA.
    if (in_search) begin
      restart_wait_step(ACQ_SEARCH, watchdog_limit, reached);
      if (!reached) return;
      apb_read(REG_STATUS, data);
      $display("acq: STATUS 0x%08x on entry to SEARCH", data);
    end
    if (!in_search || !data[ST_ACQ_FRAME_LOCK]) begin
      acq_wait_step(ACQ_DD, cycle + 2 * ACQ_LOCK_SYMBOLS / LANES, reached);
      check(reached, "the sequencer reaches DD");
      if (!reached) return;
      apb_read(REG_STATUS, data);
      check(data[ST_ACQ_FRAME_LOCK], $sformatf("frame lock in DD: STATUS 0x%08x", data));
      delay = int'($urandom_range(FRAME_LEN / LANES - 1));
      restart_read_restarts(restarts);
      apb_idle(delay);
      restart_loss(restarts, return_symbols);
      restarts_first = restarts;
      in_search_after_dd = in_search;
    end

    // Loss of signal up to 1,000 cycles into SEARCH, while its commit can still wait for a
    // frame start
    if (in_search) begin
      restart_wait_step(ACQ_SEARCH, watchdog_limit, reached);
      if (!reached && in_search_after_dd) restart_check_timeouts(restarts_first);
      if (!reached) return;
      apb_read(REG_STATUS, data);
      check(data[ST_ACQ_FRAME_LOCK] && data[11:8] == 4'(ACQ_SEARCH), $sformatf(
            "the frame synchronizer is locked on entry to SEARCH: STATUS 0x%08x", data));
      delay = int'($urandom_range(1000));
      restart_read_restarts(restarts);
      if (!in_search_after_dd) restarts_first = restarts;
      apb_idle(delay);
      restart_loss(restarts, return_symbols);
    end

    // Lock again, the sequencer leaving FRAME for PILOT, with no timeout on the way
    reached = 1'b0;
    while (!reached && fd_channel_tx_symbols() - return_symbols <= ACQ_LOCK_SYMBOLS &&
           cycle < watchdog_limit) begin
      acq_read_status(data);
      reached = data[3:0] >= 4'(ACQ_RESTART_PILOT);
      if (!reached) apb_idle(32);
    end
    lock_symbols = fd_channel_tx_symbols() - return_symbols;
    apb_read(REG_ACQ_RESTARTS, data);
    $display("acq: %s %0d symbols after the return, ACQ_RESTARTS 0x%08x", reached ?
                 "FRAME left" : "no lock", lock_symbols, data);
    $display("acq: SCAN's timeout count in the model at most %0d", restart_scan_count_max);
    check(reached && lock_symbols <= ACQ_LOCK_SYMBOLS, $sformatf(
          "the sequencer leaves FRAME on lock within 2^20 symbols of the return: %0d",
          lock_symbols));
    check(data[15:0] == restarts_first[15:0], $sformatf(
          "no timeout after the return: ACQ_RESTARTS.TIMEOUTS %0d, %0d before the loss",
          data[15:0], restarts_first[15:0]));
    check(data == 32'(fd_top_dpi_acq_restarts()), $sformatf(
          "ACQ_RESTARTS 0x%08x, the model gives 0x%08x", data, fd_top_dpi_acq_restarts()));
    check(acq_prepare_failures == 0 && acq_done_failures == 0, $sformatf(
          "%0d commit starts and %0d commit ends differ from the model", acq_prepare_failures,
          acq_done_failures));
    restart_scan_watch = 1'b0;
    e2e_active = 1'b0;
  endtask

  task automatic acq_restart_run(input string name, output bit known);
    known = 1'b1;
    case (name)
      "acq_los_scan": restart_scan_test();
      "acq_los_search": restart_search_test();
      "acq_los_locked": restart_locked_test(1'b0, 1'b0);
      "acq_los_locked_search": restart_locked_test(1'b1, 1'b0);
      "acq_los_locked_short_scan": restart_locked_test(1'b0, 1'b1);
      default: known = 1'b0;
    endcase
  endtask
