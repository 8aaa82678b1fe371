// Loss of signal while a scan or search runs, included after tb_top_acq_resets

  localparam longint RESTART_FFT_N = 4 * LANES;
  localparam logic [11:0] REG_RESTART_LIMIT_TIMING = 12'h0A8;
  localparam logic [11:0] REG_RESTART_LIMIT_CMA = 12'h0AC;
  localparam logic [11:0] REG_RESTART_SCAN_BLOCKS = 12'h144;
  localparam logic [11:0] REG_RESTART_FREQ_BASE = 12'h200;
  localparam int ACQ_RESTART_TIMING = 3;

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
  task automatic restart_start(input real beta, input real frequency);
    logic [31:0] data;
    bit reached;
    acq_read_status(data);
    check(data == 32'h1, $sformatf("the sequencer waits in DETECT after rst_n: 0x%08x", data));
    acq_channel(20.0, beta, frequency, 0.4, 0.0, 20.0);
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

  task automatic acq_restart_run(input string name, output bit known);
    known = 1'b1;
    case (name)
      "acq_los_scan": restart_scan_test();
      "acq_los_search": restart_search_test();
      default: known = 1'b0;
    endcase
  endtask
