// End-to-end tests with the seeded channel and the FEC checker, included in tb_top
// The channel and checker imports that tb_top already declares are not repeated here.

  import "DPI-C" function void fd_channel_set_format(input int format);
  import "DPI-C" function void fd_channel_set_spacing(input int spacing);
  import "DPI-C" function void fd_channel_set_start_symbol(input int symbol);
  import "DPI-C" function void fd_channel_set_snr_db(input real snr_db);
  import "DPI-C" function void fd_channel_set_cd_beta(input real beta);
  import "DPI-C" function void fd_channel_set_freq_offset(input real turns_per_symbol);
  import "DPI-C" function void fd_channel_set_linewidth(input real tx_linewidth,
                                                       input real lo_linewidth);
  import "DPI-C" function void fd_channel_set_jones(input real theta, input real phi,
                                                   input real rotation_rate);
  import "DPI-C" function void fd_channel_set_clock_ppm(input real ppm);
  import "DPI-C" function void fd_channel_set_idle_ppm(input real ppm);
  import "DPI-C" function real fd_channel_theory_ber(input int format, input real snr_db);
  import "DPI-C" function longint fd_channel_tx_frames();
  import "DPI-C" function void fd_fec_check_set_ambiguity(input int allow);
  import "DPI-C" function longint fd_fec_check_count(input int which);
  import "DPI-C" function real fd_fec_check_ber(input int pol);

  // Checker counters, in the order of fd_fec_count
  localparam int FEC_SYMBOLS_CHECKED = 2;
  localparam int FEC_FRAME_STARTS = 3;
  localparam int FEC_FRAMES_CLEAN = 4;
  localparam int FEC_FRAMES_DAMAGED = 5;
  localparam int FEC_DAMAGED_WORDS = 6;
  localparam int FEC_FLUSHES = 7;
  localparam int FEC_SYNCS = 8;
  localparam int FEC_ACCOUNTING_ERRORS = 9;
  localparam int FEC_LOST_SYMBOLS = 16;

  localparam logic [11:0] REG_E2E_TR_CONTROL = 12'h180;
  localparam logic [11:0] REG_E2E_EQ_CONTROL = 12'h1C0;
  localparam logic [11:0] REG_E2E_FOE_FREQ_BASE = 12'h200;
  localparam logic [11:0] REG_E2E_FRAME_FORMAT = 12'h244;
  localparam logic [11:0] REG_E2E_TR_OVERFLOW_COUNT = 12'h310;
  localparam int E2E_STATUS_FRAME_LOCK = 3;
  localparam int E2E_IRQ_TR_OVERFLOW = 4;
  localparam int E2E_SPACING = 32;

  bit e2e_active;
  bit e2e_monitor;

  // Channel drives the ADC ports just after the regular driver, which is kept idle
  always @(negedge clk) begin
    #1ps;
    if (e2e_active) begin
      int xi[SPB];
      int xq[SPB];
      int yi[SPB];
      int yq[SPB];
      int valid;
      valid = fd_channel_next_block(xi, xq, yi, yq);
      adc_valid = valid != 0;
      for (int i = 0; i < SPB; i++) begin
        adc_xi[i] = adc_t'(xi[i]);
        adc_xq[i] = adc_t'(xq[i]);
        adc_yi[i] = adc_t'(yi[i]);
        adc_yq[i] = adc_t'(yq[i]);
      end
    end
  end

  always @(negedge clk) begin
    if (e2e_monitor && rst_n === 1'b1 && fec_valid === 1'b1) begin
      void'(fd_fec_check_word(1, fec_llr, fec_lane_mask, int'(fec_frame_start),
                              int'(fec_start_lane), int'(fec_damaged)));
    end
  end

  // Channel with the impairments the acquisition steps undo
  function automatic void e2e_channel(input int format, input real snr_db, input real beta,
                                      input real frequency, input real ppm);
    fd_channel_defaults();
    fd_channel_set_format(format);
    fd_channel_set_spacing(E2E_SPACING);
    fd_channel_set_start_symbol(int'($urandom_range(FRAME_LEN - 1)));
    fd_channel_set_snr_db(snr_db);
    fd_channel_set_clock_ppm(ppm);
    fd_channel_set_cd_beta(beta);
    fd_channel_set_freq_offset(frequency);
    // +e2e_clean leaves AWGN and the clock offset only, to separate channel effects
    if (!$test$plusargs("e2e_clean")) begin
      fd_channel_set_linewidth(1.0e-5, 1.0e-5);
      fd_channel_set_jones(0.4, 0.3, 0.0);
    end
    fd_channel_set_idle_ppm(400.0);
    void'(fd_channel_init(LANES, seed));
  endfunction

  task automatic e2e_commit();
    bit reached;
    wait_status_bit(ST_BUSY, 1'b0, 4000, reached);
    check(reached, "COMMIT_BUSY clears before a new commit");
    apb_write(REG_COMMIT, 32'h1);
  endtask

  task automatic e2e_wait_lock(input int frames, output bit locked);
    wait_status_bit(E2E_STATUS_FRAME_LOCK, 1'b1, frames * FRAME_LEN / LANES / 12, locked);
  endtask

  // Software-stepped acquisition: dispersion, CMA and the frequency word, then tracking modes
  task automatic e2e_acquire(input int format, input int beta, input real frequency,
                             output bit locked);
    apb_write(REG_CDC_BETA, beta);
    apb_write(REG_E2E_FOE_FREQ_BASE, 32'(longint'(frequency * 4294967296.0)));
    apb_write(REG_E2E_EQ_CONTROL, 32'h0000_0060);
    // Larger equalizer steps than the reset value, so the taps form the matched filter within
    // a few frames. At the reset steps they stay near the centre spike and pass the
    // out-of-band noise, which costs about 2.5 dB.
    apb_write(REG_EQ_MU, 32'h0008_0707);
    apb_write(REG_E2E_FRAME_FORMAT, {16'h0, 8'(E2E_SPACING), 6'h0, 2'(format)});
    e2e_commit();
    e2e_wait_lock(12, locked);
    check(locked, $sformatf("frame lock after CMA with format %0d", format));
    if (!locked || $test$plusargs("e2e_cma_only")) return;
    if (format == 1) begin
      apb_write(REG_E2E_EQ_CONTROL, 32'h0000_0061);
      e2e_commit();
      apb_idle(2 * FRAME_LEN / LANES);
    end
    apb_write(REG_E2E_EQ_CONTROL, 32'h0000_0062);
    apb_write(REG_E2E_TR_CONTROL, 32'h0000_0007);
    e2e_commit();
    apb_idle(2 * FRAME_LEN / LANES);
  endtask

  // Tracking over several frames: accounting and BER within 1 dB of theory
  task automatic e2e_tracking(input int format, input real snr_db);
    int frames;
    int beta;
    real frequency;
    real bound;
    real ber[2];
    bit locked;
    logic [31:0] data;
    if (!$value$plusargs("frames=%d", frames)) frames = 3;
    beta = $test$plusargs("e2e_clean") ? 0 : 4000000;
    frequency = $test$plusargs("e2e_clean") ? 0.0 : 0.002;
    e2e_channel(format, snr_db, real'(beta), frequency, 20.0);
    watchdog_limit = cycle + longint'(frames + 24) * FRAME_LEN / LANES * 2;
    e2e_active = 1'b1;
    e2e_acquire(format, beta, frequency, locked);
    if (!locked) return;

    fd_fec_check_init(LANES);
    if ($test$plusargs("e2e_ambiguity")) fd_fec_check_set_ambiguity(1);
    e2e_monitor = 1'b1;
    apb_idle((frames + 1) * FRAME_LEN / LANES);
    e2e_monitor = 1'b0;
    fd_fec_check_report();

    bound = fd_channel_theory_ber(format, snr_db - 1.0);
    ber[0] = fd_fec_check_ber(0);
    ber[1] = fd_fec_check_ber(1);
    check(fd_fec_check_count(FEC_SYNCS) == 1, "FEC checker found the transmitted frames once");
    check(fd_fec_check_count(FEC_ACCOUNTING_ERRORS) == 0, "symbol accounting");
    check(fd_fec_check_errors() == 0, "FEC word format");
    check(fd_fec_check_count(FEC_FLUSHES) == 0, "no flush while tracking");
    check(fd_fec_check_count(FEC_FRAMES_CLEAN) >= longint'(frames - 1),
          $sformatf("%0d clean frames checked", fd_fec_check_count(FEC_FRAMES_CLEAN)));
    check(ber[0] <= bound, $sformatf("BER X %.3e within bound %.3e", ber[0], bound));
    check(ber[1] <= bound, $sformatf("BER Y %.3e within bound %.3e", ber[1], bound));
    apb_read(REG_STATUS, data);
    check(data[E2E_STATUS_FRAME_LOCK], "frame lock held");
    e2e_active = 1'b0;
  endtask

  // Idle-cycle rule broken on a fast transmitter: one drop, interrupt, damaged frame, clean frames
  task automatic e2e_overflow();
    int beta;
    real frequency;
    bit locked;
    bit overflowed;
    longint clean_before;
    logic [31:0] data;
    beta = $test$plusargs("e2e_clean") ? 0 : 4000000;
    frequency = $test$plusargs("e2e_clean") ? 0.0 : 0.002;
    e2e_channel(0, 12.0, real'(beta), frequency, 100.0);
    watchdog_limit = cycle + longint'(48) * FRAME_LEN / LANES * 2;
    e2e_active = 1'b1;
    apb_write(REG_IRQ_ENABLE, 32'(1 << E2E_IRQ_TR_OVERFLOW));
    e2e_acquire(0, beta, frequency, locked);
    if (!locked) return;
    apb_read(REG_IRQ_STATUS, data);
    check(!data[E2E_IRQ_TR_OVERFLOW], "no overflow while the idle rule holds");
    check(irq === 1'b0, "irq low before the overflow");

    fd_fec_check_init(LANES);
    e2e_monitor = 1'b1;
    apb_idle(2 * FRAME_LEN / LANES);
    clean_before = fd_fec_check_count(FEC_FRAMES_CLEAN);

    fd_channel_set_idle_ppm(0.0);
    overflowed = 1'b0;
    for (int i = 0; i < 24 * FRAME_LEN / LANES / 64 && !overflowed; i++) begin
      apb_idle(64);
      overflowed = irq === 1'b1;
    end
    fd_channel_set_idle_ppm(400.0);
    check(overflowed, "irq on TR_OVERFLOW after the idle rule is broken");
    apb_read(REG_IRQ_STATUS, data);
    check(data[E2E_IRQ_TR_OVERFLOW], "IRQ_STATUS.TR_OVERFLOW set");
    apb_read(REG_E2E_TR_OVERFLOW_COUNT, data);
    check(data[15:0] != 0, $sformatf("TR_OVERFLOW_COUNT %0d", data[15:0]));
    apb_write(REG_IRQ_STATUS, 32'(1 << E2E_IRQ_TR_OVERFLOW));

    apb_idle(4 * FRAME_LEN / LANES);
    e2e_monitor = 1'b0;
    fd_fec_check_report();
    check(fd_fec_check_count(FEC_FRAMES_DAMAGED) >= 1, "damaged frame marked");
    check(fd_fec_check_count(FEC_DAMAGED_WORDS) > 0, "fec_damaged seen");
    // A dropped block is LANES symbols, of which the pilots are not payload
    check(fd_fec_check_count(FEC_LOST_SYMBOLS) >= longint'(LANES - LANES / E2E_SPACING - 1) &&
              fd_fec_check_count(FEC_LOST_SYMBOLS) <= longint'(LANES) *
              fd_fec_check_count(FEC_FRAMES_DAMAGED),
          $sformatf("one block of symbols lost per damaged frame, %0d lost",
                    fd_fec_check_count(FEC_LOST_SYMBOLS)));
    check(fd_fec_check_count(FEC_ACCOUNTING_ERRORS) == 0, "symbol accounting around the drop");
    check(fd_fec_check_errors() == 0, "FEC word format");
    check(fd_fec_check_count(FEC_FRAMES_CLEAN) >= clean_before + 2, "clean frames after the drop");
    check(fd_fec_check_ber(0) <= fd_channel_theory_ber(0, 11.0), "BER X of the clean frames");
    e2e_active = 1'b0;
  endtask

  task automatic e2e_run(input string name, output bit known);
    known = 1'b1;
    case (name)
      "e2e_qpsk": e2e_tracking(0, 9.0);
      "e2e_16qam": e2e_tracking(1, 16.0);
      "e2e_overflow": e2e_overflow();
      default: known = 1'b0;
    endcase
  endtask
