// Blind mode end to end on the seeded channel, included in tb_top after tb_top_e2e.svh

  import "DPI-C" function void fd_channel_set_blind(input int blind);
  import "DPI-C" function void fd_plain_check_init();
  import "DPI-C" function void fd_plain_check_block(
    input int lock,
    input int index0,
    input int spacing,
    input int x_re[LANES],
    input int x_im[LANES],
    input int y_re[LANES],
    input int y_im[LANES]
  );
  import "DPI-C" function longint fd_plain_check_count(input int which);

  localparam int PLAIN_SYMBOLS = 0;
  localparam int PLAIN_BITS = 1;
  localparam int PLAIN_ERRORS = 2;
  localparam int PLAIN_FAILURES = 3;
  localparam int BLIND_FEC_BITS_X = 11;
  localparam int BLIND_FEC_BITS_Y = 12;
  localparam int BLIND_FEC_BIT_ERRORS_X = 13;
  localparam int BLIND_FEC_BIT_ERRORS_Y = 14;
  localparam logic [11:0] REG_BLIND_FRAME_CPR = 12'h250;
  localparam logic [11:0] REG_BLIND_SLIP_COUNT = 12'h324;
  localparam int BLIND_BIT = 16;
  // M = 1, N = 15, two ML stages, 16 test angles, rectangular, as the 64QAM accuracy target
  localparam logic [31:0] BLIND_CPR = 32'h0000_12F1;
  localparam real BLIND_FACTOR = 1.43;
  localparam real BLIND_TOLERANCE = 0.15;
  // Two 100 kHz lasers at 42.67 GBd
  localparam real BLIND_LINEWIDTH = 100.0e3 / 42.67e9;

  bit blind_plain_on;

  // Carrier recovery output to the plain decisions, which need the symbols before the
  // differential decoding of the demapper
  always @(negedge clk) begin
    if (blind_plain_on && rst_n === 1'b1 && dut.cpr_dm_valid === 1'b1) begin
      int x_re[LANES];
      int x_im[LANES];
      int y_re[LANES];
      int y_im[LANES];
      for (int l = 0; l < LANES; l++) begin
        x_re[l] = int'(dut.cpr_dm_block.x[l].re);
        x_im[l] = int'(dut.cpr_dm_block.x[l].im);
        y_re[l] = int'(dut.cpr_dm_block.y[l].re);
        y_im[l] = int'(dut.cpr_dm_block.y[l].im);
      end
      fd_plain_check_block(int'(dut.cpr_dm_frame.lock), int'(dut.cpr_dm_frame.index), E2E_SPACING,
                           x_re, x_im, y_re, y_im);
    end
  end

  function automatic logic [31:0] blind_frame_format(input int format);
    logic [31:0] value;
    value = {16'h0, 8'(E2E_SPACING), 6'h0, 2'(format)};
    value[BLIND_BIT] = 1'b1;
    return value;
  endfunction

  // The acquisition of e2e_acquire with blind mode set in its first commit, while unlocked
  task automatic blind_acquire(input int format, input int beta, input real frequency,
                               output bit locked);
    int corrections;
    apb_write(REG_CDC_BETA, beta);
    apb_write(REG_E2E_FOE_FREQ_BASE, 32'(longint'(frequency * 4294967296.0)));
    apb_write(REG_E2E_EQ_CONTROL, 32'h0000_0060);
    apb_write(REG_E2E_TR_CONTROL, E2E_TR_ACQUIRE);
    apb_write(REG_E2E_FRAME_FORMAT, blind_frame_format(format));
    apb_write(REG_BLIND_FRAME_CPR, BLIND_CPR);
    e2e_commit();
    e2e_wait_lock(12, locked, corrections);
    check(locked, $sformatf("frame lock in blind mode with format %0d", format));
    if (!locked) return;
    apb_write(REG_E2E_EQ_CONTROL, 32'h0000_0062);
    apb_write(REG_E2E_TR_CONTROL, E2E_TR_TRACK);
    e2e_commit();
    apb_idle(2 * FRAME_LEN / LANES);
    e2e_show_state("tracking in blind mode");
  endtask

  // DP-64QAM in blind mode: accounting, no slip flag, and the differential-coding factor, the
  // bit error ratio on the FEC port over that of the plain decisions of the same symbols
  task automatic blind_qam64();
    int frames;
    int start_symbol;
    bit locked;
    real snr_db;
    real ber;
    real ber_plain;
    real factor;
    real spread;
    longint errors;
    logic [31:0] data;
    if (!$value$plusargs("frames=%d", frames)) frames = 4;
    snr_db = 21.0;
    void'($value$plusargs("snr=%f", snr_db));
    start_symbol = int'($urandom_range(FRAME_LEN - 1));
    $display("blind: channel seed %0d, first symbol %0d, %.1f dB", seed, start_symbol, snr_db);
    fd_channel_defaults();
    fd_channel_set_format(2);
    fd_channel_set_blind(1);
    fd_channel_set_spacing(E2E_SPACING);
    fd_channel_set_start_symbol(start_symbol);
    fd_channel_set_snr_db(snr_db);
    fd_channel_set_clock_ppm(20.0);
    fd_channel_set_cd_beta(4000000.0);
    fd_channel_set_freq_offset(0.002);
    fd_channel_set_linewidth(BLIND_LINEWIDTH, BLIND_LINEWIDTH);
    fd_channel_set_jones(0.4, 0.3, 0.0);
    fd_channel_set_idle_ppm(400.0);
    void'(fd_channel_init(LANES, seed));
    watchdog_limit = cycle + longint'(frames + 24) * FRAME_LEN / LANES * 2;
    e2e_start();
    blind_acquire(2, 4000000, 0.002, locked);
    if (!locked) return;

    fd_fec_check_init(LANES);
    fd_plain_check_init();
    e2e_monitor = 1'b1;
    blind_plain_on = 1'b1;
    apb_idle((frames + 1) * FRAME_LEN / LANES);
    e2e_monitor = 1'b0;
    blind_plain_on = 1'b0;
    fd_fec_check_report();

    errors = fd_fec_check_count(BLIND_FEC_BIT_ERRORS_X) + fd_fec_check_count(BLIND_FEC_BIT_ERRORS_Y);
    ber = real'(errors) /
        real'(fd_fec_check_count(BLIND_FEC_BITS_X) + fd_fec_check_count(BLIND_FEC_BITS_Y));
    ber_plain = real'(fd_plain_check_count(PLAIN_ERRORS)) / real'(fd_plain_check_count(PLAIN_BITS));
    factor = ber_plain > 0.0 ? ber / ber_plain : 0.0;
    // 95% interval of a ratio of two counts taken as independent, which overstates it
    spread = errors > 0 && fd_plain_check_count(PLAIN_ERRORS) > 0 ?
        1.96 * $sqrt(1.0 / real'(errors) + 1.0 / real'(fd_plain_check_count(PLAIN_ERRORS))) : 1.0;
    $display("blind: %0d plain symbols, BER %.3e after differential decoding, %.3e plain, factor %.3f +- %.1f%%",
             fd_plain_check_count(PLAIN_SYMBOLS), ber, ber_plain, factor, 100.0 * spread);
    check(fd_fec_check_count(FEC_SYNCS) == 1, "FEC checker found the transmitted frames once");
    check(fd_fec_check_count(FEC_ACCOUNTING_ERRORS) == 0, "symbol accounting");
    check(fd_fec_check_errors() == 0, "FEC word format");
    check(fd_fec_check_count(FEC_FLUSHES) == 0, "no flush while tracking");
    check(fd_fec_check_count(FEC_FRAMES_CLEAN) >= longint'(frames - 1),
          $sformatf("%0d clean frames checked", fd_fec_check_count(FEC_FRAMES_CLEAN)));
    check(fd_plain_check_count(PLAIN_FAILURES) == 0 && fd_plain_check_count(PLAIN_SYMBOLS) >
          longint'(frames - 1) * (FRAME_LEN / 2), $sformatf(
          "plain decisions of %0d symbols", fd_plain_check_count(PLAIN_SYMBOLS)));
    check(spread <= 0.05, $sformatf("factor known to %.1f%%", 100.0 * spread));
    check(factor >= BLIND_FACTOR * (1.0 - BLIND_TOLERANCE) &&
              factor <= BLIND_FACTOR * (1.0 + BLIND_TOLERANCE),
          $sformatf("differential-coding factor %.3f within %.0f%% of %.2f", factor,
                    100.0 * BLIND_TOLERANCE, BLIND_FACTOR));
    apb_read(REG_BLIND_SLIP_COUNT, data);
    check(data == 32'h0, $sformatf("no slip flagged in blind mode, CPR_SLIP_COUNT 0x%08x", data));
    apb_read(REG_STATUS, data);
    check(data[E2E_STATUS_FRAME_LOCK], "frame lock held");
    e2e_active = 1'b0;
  endtask

  // DP-16QAM in blind mode with the tracking loop on. After lock the channel's offset drifts by
  // BLIND_DRIFT turns per symbol over BLIND_DRIFT_FRAMES frames and then holds. The integrator
  // must take the drift in, with lock held, exact accounting, no slip flag and bit errors within
  // the bound of the test plan.
  localparam real BLIND_DRIFT_OFFSET = 0.002;
  // 40 MHz at 42.67 GBd
  localparam real BLIND_DRIFT = 40.0e6 / 42.67e9;
  localparam int BLIND_DRIFT_FRAMES = 8;
  localparam int BLIND_HOLD_FRAMES = 4;
  localparam real BLIND_DRIFT_SNR_DB = 16.0;
  localparam real BLIND_DRIFT_TOLERANCE = 0.1;
  // Tracking on at KI_SHIFT = 8, the reset value
  localparam logic [31:0] BLIND_FOE_TRACK = 32'h0000_0801;
  localparam logic [31:0] BLIND_FOE_HOLD = 32'h0000_0800;
  localparam int BLIND_IRQ_FRAME_UNLOCK = 3;

  task automatic blind_drift();
    bit locked;
    int start_symbol;
    int corrections;
    int steps;
    longint step_cycles;
    longint base;
    longint moved;
    real bound;
    real ber[2];
    logic [31:0] data;
    start_symbol = int'($urandom_range(FRAME_LEN - 1));
    $display("blind: drift, channel seed %0d, first symbol %0d, %.1f dB", seed, start_symbol,
             BLIND_DRIFT_SNR_DB);
    fd_channel_defaults();
    fd_channel_set_format(1);
    fd_channel_set_blind(1);
    fd_channel_set_spacing(E2E_SPACING);
    fd_channel_set_start_symbol(start_symbol);
    fd_channel_set_snr_db(BLIND_DRIFT_SNR_DB);
    fd_channel_set_clock_ppm(20.0);
    fd_channel_set_cd_beta(4000000.0);
    fd_channel_set_freq_offset(BLIND_DRIFT_OFFSET);
    fd_channel_set_linewidth(1.0e-5, 1.0e-5);
    fd_channel_set_jones(0.4, 0.3, 0.0);
    fd_channel_set_idle_ppm(400.0);
    void'(fd_channel_init(LANES, seed));
    watchdog_limit = cycle + longint'(BLIND_DRIFT_FRAMES + BLIND_HOLD_FRAMES + 30) * FRAME_LEN /
        LANES * 2;
    e2e_start();

    // Acquisition with the loop held, then tracking with the loop on
    base = longint'(BLIND_DRIFT_OFFSET * 4294967296.0);
    apb_write(REG_SEARCH_FOE_CONTROL, BLIND_FOE_HOLD);
    apb_write(REG_CDC_BETA, 4000000);
    apb_write(REG_E2E_FOE_FREQ_BASE, 32'(base));
    apb_write(REG_E2E_EQ_CONTROL, 32'h0000_0060);
    apb_write(REG_E2E_TR_CONTROL, E2E_TR_ACQUIRE);
    apb_write(REG_E2E_FRAME_FORMAT, blind_frame_format(1));
    apb_write(REG_BLIND_FRAME_CPR, BLIND_CPR);
    e2e_commit();
    e2e_wait_lock(12, locked, corrections);
    check(locked, "frame lock in blind mode with 16QAM");
    if (!locked) return;
    apb_write(REG_E2E_EQ_CONTROL, 32'h0000_0062);
    apb_write(REG_E2E_TR_CONTROL, E2E_TR_TRACK);
    apb_write(REG_SEARCH_FOE_CONTROL, BLIND_FOE_TRACK);
    e2e_commit();
    apb_idle(2 * FRAME_LEN / LANES);
    e2e_show_state("tracking in blind mode");
    apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);

    fd_fec_check_init(LANES);
    e2e_monitor = 1'b1;
    apb_idle(FRAME_LEN / LANES);

    // A linear drift in steps of 64 cycles, phase-continuous in the channel
    step_cycles = 64;
    steps = int'(longint'(BLIND_DRIFT_FRAMES) * FRAME_LEN / LANES / step_cycles);
    for (int k = 1; k <= steps; k++) begin
      apb_idle(int'(step_cycles));
      fd_channel_set_freq_offset(BLIND_DRIFT_OFFSET + BLIND_DRIFT * real'(k) / real'(steps));
    end
    apb_idle(BLIND_HOLD_FRAMES * FRAME_LEN / LANES);
    e2e_monitor = 1'b0;
    fd_fec_check_report();

    acq_snapshot_word(data);
    moved = longint'($signed(data)) - base;
    $display("blind: word 0x%08x, moved %0d of %0d by the drift", data, moved,
             longint'(BLIND_DRIFT * 4294967296.0));
    check(real'(moved) >= (1.0 - BLIND_DRIFT_TOLERANCE) * BLIND_DRIFT * 4294967296.0 &&
              real'(moved) <= (1.0 + BLIND_DRIFT_TOLERANCE) * BLIND_DRIFT * 4294967296.0,
          $sformatf("the integrator follows the drift: %0d of %0d", moved,
                    longint'(BLIND_DRIFT * 4294967296.0)));

    // A decoded quadrant bit is wrong only when the symbol or its reference is, so the
    // differential code at most doubles the bit error ratio of the AWGN theory at 1 dB less SNR
    bound = 2.0 * fd_channel_theory_ber(1, BLIND_DRIFT_SNR_DB - 1.0);
    ber[0] = fd_fec_check_ber(0);
    ber[1] = fd_fec_check_ber(1);
    check(ber[0] <= bound, $sformatf("BER X %.3e within bound %.3e", ber[0], bound));
    check(ber[1] <= bound, $sformatf("BER Y %.3e within bound %.3e", ber[1], bound));
    check(fd_fec_check_count(FEC_SYNCS) == 1, "FEC checker found the transmitted frames once");
    check(fd_fec_check_count(FEC_ACCOUNTING_ERRORS) == 0, "symbol accounting");
    check(fd_fec_check_errors() == 0, "FEC word format");
    check(fd_fec_check_count(FEC_FLUSHES) == 0, "no flush while tracking");
    check(fd_fec_check_count(FEC_FRAMES_CLEAN) >= longint'(BLIND_DRIFT_FRAMES + BLIND_HOLD_FRAMES),
          $sformatf("%0d clean frames checked", fd_fec_check_count(FEC_FRAMES_CLEAN)));
    apb_read(REG_BLIND_SLIP_COUNT, data);
    check(data == 32'h0, $sformatf("no slip flagged in blind mode, CPR_SLIP_COUNT 0x%08x", data));
    apb_read(REG_IRQ_STATUS, data);
    check(!data[BLIND_IRQ_FRAME_UNLOCK], "frame lock never lost during the drift");
    apb_read(REG_STATUS, data);
    check(data[E2E_STATUS_FRAME_LOCK], "frame lock held");
    e2e_active = 1'b0;
  endtask

  task automatic blind_run(input string name, output bit known);
    known = 1'b1;
    case (name)
      "blind": blind_qam64();
      "blind_drift": blind_drift();
      default: known = 1'b0;
    endcase
  endtask
