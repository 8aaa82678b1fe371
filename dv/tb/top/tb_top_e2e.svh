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
  import "DPI-C" function void fd_channel_set_dgd(input real dgd_symbols, input real axis_angle);
  import "DPI-C" function void fd_channel_set_clock_ppm(input real ppm);
  import "DPI-C" function void fd_channel_set_idle_ppm(input real ppm);
  import "DPI-C" function void fd_channel_set_seeds(input int seed_x, input int seed_y);
  import "DPI-C" function int fd_top_dpi_eq_header_reloads();
  import "DPI-C" function int fd_top_dpi_eq_header_reload_seq();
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
  localparam logic [11:0] REG_E2E_EQ_COMMAND = 12'h1CC;
  localparam logic [11:0] REG_E2E_TR_CLOCK_OFFSET = 12'h30C;
  localparam logic [11:0] REG_E2E_TR_OVERFLOW_COUNT = 12'h310;
  localparam logic [11:0] REG_E2E_EQ_CENTROID = 12'h314;
  localparam logic [11:0] REG_E2E_EQ_SINGULARITY_COUNT = 12'h318;
  localparam logic [11:0] REG_E2E_FS_STATUS = 12'h320;
  localparam logic [11:0] REG_E2E_ACQ_LIMIT_RDE = 12'h0BC;
  localparam int E2E_STATUS_FRAME_LOCK = 3;
  localparam int E2E_STATUS_RELOAD_PENDING = 5;
  localparam int E2E_IRQ_FRAME_UNLOCK = 3;
  localparam int E2E_IRQ_TR_OVERFLOW = 4;
  localparam int E2E_IRQ_EQ_HEADER = 12;
  localparam int E2E_FS_HEADER_FOUND = 1;
  localparam int E2E_FS_SWAP = 2;
  localparam int E2E_SPACING = 32;
  localparam real E2E_PI = 3.14159265358979;

  // Timing loop settings written by the tests. The centroid feedback stays off, because after a
  // Y-row shift or with DGD it pulls the loop past the tone error's half-symbol range (known
  // issues).
  localparam logic [31:0] E2E_TR_ACQUIRE = 32'h0000_0001;
  localparam logic [31:0] E2E_TR_TRACK = 32'h0000_0003;

  bit e2e_active;
  bit e2e_monitor;
  // Zero samples in place of the channel's, on the channel's valid pattern
  bit e2e_silent;

  // Lagged single source at the ADC for the reload test: X = (x + s·y) / n and Y = (x − s·y) / n
  // one symbol later, n = sqrt(1 + s²). The share s of the Y source ramps from 0 to 1, so CMA
  // first learns the X source on both outputs and then keeps it while a 45° rotation with one
  // symbol of delay on the Y pair fades in.
  localparam int E2E_LAG_SAMPLES = 2;
  localparam int E2E_SEED_X = 'h6EDD;
  localparam int E2E_SEED_Y = 'h521D;
  bit e2e_lagged;
  longint e2e_ramp_start;
  longint e2e_ramp_cycles;
  int e2e_lag_i[E2E_LAG_SAMPLES];
  int e2e_lag_q[E2E_LAG_SAMPLES];

  function automatic int e2e_clip(input real value);
    int rounded;
    rounded = int'(value);
    return rounded < -128 ? -128 : rounded > 127 ? 127 : rounded;
  endfunction

  function automatic void e2e_lagged_source(inout int xi[SPB], inout int xq[SPB],
                                            inout int yi[SPB], inout int yq[SPB]);
    real share;
    real norm;
    int mixed_i[SPB + E2E_LAG_SAMPLES];
    int mixed_q[SPB + E2E_LAG_SAMPLES];
    share = cycle < e2e_ramp_start ? 0.0 :
        cycle >= e2e_ramp_start + e2e_ramp_cycles ? 1.0 :
        real'(cycle - e2e_ramp_start + 1) / real'(e2e_ramp_cycles);
    norm = $sqrt(1.0 + share * share);
    for (int i = 0; i < E2E_LAG_SAMPLES; i++) begin
      mixed_i[i] = e2e_lag_i[i];
      mixed_q[i] = e2e_lag_q[i];
    end
    for (int i = 0; i < SPB; i++) begin
      mixed_i[i+E2E_LAG_SAMPLES] = e2e_clip((real'(xi[i]) - share * real'(yi[i])) / norm);
      mixed_q[i+E2E_LAG_SAMPLES] = e2e_clip((real'(xq[i]) - share * real'(yq[i])) / norm);
      xi[i] = e2e_clip((real'(xi[i]) + share * real'(yi[i])) / norm);
      xq[i] = e2e_clip((real'(xq[i]) + share * real'(yq[i])) / norm);
    end
    for (int i = 0; i < SPB; i++) begin
      yi[i] = mixed_i[i];
      yq[i] = mixed_q[i];
    end
    for (int i = 0; i < E2E_LAG_SAMPLES; i++) begin
      e2e_lag_i[i] = mixed_i[SPB+i];
      e2e_lag_q[i] = mixed_q[SPB+i];
    end
  endfunction

  // Channel drives the ADC ports just after the regular driver, which is kept idle. Every
  // accepted block also goes to the chained model, so the boundaries are compared in these
  // tests as well (+e2e_no_model turns that off).
  always @(negedge clk) begin
    #1ps;
    if (e2e_active) begin
      int xi[SPB];
      int xq[SPB];
      int yi[SPB];
      int yq[SPB];
      int valid;
      adc_block_t block;
      valid = fd_channel_next_block(xi, xq, yi, yq);
      if (valid != 0 && e2e_lagged) e2e_lagged_source(xi, xq, yi, yq);
      if (e2e_silent) begin
        for (int i = 0; i < SPB; i++) begin
          xi[i] = 0;
          xq[i] = 0;
          yi[i] = 0;
          yq[i] = 0;
        end
      end
      adc_valid = valid != 0;
      for (int i = 0; i < SPB; i++) begin
        block.xi[i] = adc_t'(xi[i]);
        block.xq[i] = adc_t'(xq[i]);
        block.yi[i] = adc_t'(yi[i]);
        block.yq[i] = adc_t'(yq[i]);
      end
      adc_xi = block.xi;
      adc_xq = block.xq;
      adc_yi = block.yi;
      adc_yq = block.yq;
      if (valid != 0 && adc_accepting) begin
        adc_queue.push_back(block);
        adc_accept_cycle.push_back(cycle);
      end
    end
  end

  // Start of the channel after a reset, with the model fed from the first block
  task automatic e2e_start();
    model_on = !$test$plusargs("e2e_no_model");
    adc_accepting = model_on;
    e2e_active = 1'b1;
  endtask

  always @(negedge clk) begin
    if (e2e_monitor && rst_n === 1'b1 && fec_valid === 1'b1) begin
      void'(fd_fec_check_word(1, fec_llr, fec_lane_mask, int'(fec_frame_start),
                              int'(fec_start_lane), int'(fec_damaged)));
    end
  end

  // Channel with the impairments the acquisition steps undo
  function automatic void e2e_channel(input int format, input real snr_db, input real beta,
                                      input real frequency, input real ppm);
    int start_symbol;
    start_symbol = int'($urandom_range(FRAME_LEN - 1));
    $display("e2e: channel seed %0d, first symbol %0d", seed, start_symbol);
    fd_channel_defaults();
    fd_channel_set_format(format);
    fd_channel_set_spacing(E2E_SPACING);
    fd_channel_set_start_symbol(start_symbol);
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
    longint go_cycle;
    commit_when_idle(go_cycle);
  endtask

  // Frame lock with the software steps of acquisition. A swapped header pair takes a row
  // exchange and a skewed one a Y-row shift. The held pair fields stay until a new pair forms,
  // so each command waits a little over a frame before the fields are read again.
  task automatic e2e_wait_lock(input int frames, output bit locked, output int corrections);
    logic [31:0] status;
    logic [31:0] fs_status;
    longint limit;
    longint settle;
    int distance;
    limit = cycle + longint'(frames) * FRAME_LEN / LANES;
    settle = cycle + FRAME_LEN / LANES;
    corrections = 0;
    locked = 1'b0;
    while (cycle < limit) begin
      apb_read(REG_STATUS, status);
      locked = status[E2E_STATUS_FRAME_LOCK];
      if (locked) break;
      if (cycle >= settle) begin
        apb_read(REG_E2E_FS_STATUS, fs_status);
        distance = int'($signed(fs_status[15:8]));
        if (fs_status[E2E_FS_HEADER_FOUND] && (fs_status[E2E_FS_SWAP] || distance != 0)) begin
          if (fs_status[E2E_FS_SWAP]) apb_write(REG_E2E_EQ_COMMAND, 32'h2);
          else if (distance >= -8 && distance <= 7)
            apb_write(REG_E2E_EQ_COMMAND, {24'h0, 4'(distance), 4'h0});
          e2e_commit();
          corrections++;
          settle = cycle + longint'(FRAME_LEN / LANES) * 5 / 4;
        end
      end
      apb_idle(FRAME_LEN / LANES / 16);
    end
    $display("e2e: frame lock %0d at cycle %0d after %0d corrections", locked, cycle, corrections);
  endtask

  // Readbacks that show where an acquisition went
  task automatic e2e_show_state(input string when);
    logic [31:0] clock;
    logic [31:0] centroid;
    logic [31:0] fs_status;
    logic [31:0] status;
    apb_read(REG_STATUS, status);
    apb_read(REG_E2E_TR_CLOCK_OFFSET, clock);
    apb_read(REG_E2E_EQ_CENTROID, centroid);
    apb_read(REG_E2E_FS_STATUS, fs_status);
    $display("e2e: %s at cycle %0d: STATUS 0x%02x, clock %.1f ppm, centroid %0d, FS_STATUS 0x%04x",
             when, cycle, status[7:0], real'($signed(clock)) * 1.0e6 / (33554432.0 * real'(LANES)),
             $signed(centroid), fs_status[15:0]);
  endtask

  // Software-stepped acquisition: dispersion, CMA and the frequency word, then DD. 16QAM and
  // 64QAM pass through RDE between them for the sequencer's RDE dwell (ACQ_LIMIT_RDE blocks), as
  // the sequencer runs them, unless +e2e_no_rde asks for CMA straight to DD. QPSK has one ring,
  // where RDE is CMA.
  task automatic e2e_acquire(input int format, input int beta, input real frequency,
                             output bit locked);
    int corrections;
    logic [31:0] dwell;
    apb_write(REG_CDC_BETA, beta);
    apb_write(REG_E2E_FOE_FREQ_BASE, 32'(longint'(frequency * 4294967296.0)));
    apb_write(REG_E2E_EQ_CONTROL, 32'h0000_0060);
    apb_write(REG_E2E_TR_CONTROL, E2E_TR_ACQUIRE);
    apb_write(REG_E2E_FRAME_FORMAT, {16'h0, 8'(E2E_SPACING), 6'h0, 2'(format)});
    e2e_commit();
    e2e_wait_lock(12, locked, corrections);
    check(locked, $sformatf("frame lock after CMA with format %0d", format));
    if (!locked || $test$plusargs("e2e_cma_only")) return;
    if ((format == 1 || format == 2) && !$test$plusargs("e2e_no_rde")) begin
      apb_read(REG_E2E_ACQ_LIMIT_RDE, dwell);
      apb_write(REG_E2E_EQ_CONTROL, 32'h0000_0061);
      e2e_commit();
      apb_idle(int'(dwell[23:0]));
      e2e_show_state("after RDE");
    end
    apb_write(REG_E2E_EQ_CONTROL, 32'h0000_0062);
    apb_write(REG_E2E_TR_CONTROL, E2E_TR_TRACK);
    e2e_commit();
    apb_idle(2 * FRAME_LEN / LANES);
    e2e_show_state("tracking");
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
    e2e_start();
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
    e2e_start();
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
    e2e_show_state("idle rule broken");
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

  // Long run at a large clock offset inside the idle-cycle rule: every frame clean, no drop
  task automatic e2e_long_ppm(input real ppm);
    int symbols;
    int frames;
    longint limit;
    longint overflows_before;
    real clock_ppm;
    bit locked;
    logic [31:0] data;
    if (!$value$plusargs("symbols=%d", symbols)) symbols = 1 << 20;
    frames = (symbols + FRAME_LEN - 1) / FRAME_LEN;
    e2e_channel(0, 12.0, 4000000.0, 0.002, ppm);
    fd_channel_set_idle_ppm(200.0);
    limit = cycle + longint'(frames + 24) * FRAME_LEN / LANES * 2;
    watchdog_limit = limit + 1000;
    e2e_start();
    e2e_acquire(0, 4000000, 0.002, locked);
    if (!locked) return;

    apb_read(REG_E2E_TR_OVERFLOW_COUNT, data);
    overflows_before = longint'(data[15:0]);
    apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    fd_fec_check_init(LANES);
    e2e_monitor = 1'b1;
    while (fd_fec_check_count(FEC_FRAMES_CLEAN) + fd_fec_check_count(FEC_FRAMES_DAMAGED) <
           longint'(frames) && cycle < limit)
      apb_idle(FRAME_LEN / LANES);
    e2e_monitor = 1'b0;
    fd_fec_check_report();
    e2e_show_state("end of the run");

    check(fd_fec_check_count(FEC_FRAMES_CLEAN) >= longint'(frames),
          $sformatf("%0d clean frames of %0d symbols each, %0d needed",
                    fd_fec_check_count(FEC_FRAMES_CLEAN), FRAME_LEN, frames));
    check(fd_fec_check_count(FEC_SYNCS) == 1, "FEC checker found the transmitted frames once");
    check(fd_fec_check_count(FEC_ACCOUNTING_ERRORS) == 0, "symbol accounting");
    check(fd_fec_check_errors() == 0, "FEC word format");
    check(fd_fec_check_count(FEC_FLUSHES) == 0, "no flush");
    check(fd_fec_check_count(FEC_FRAMES_DAMAGED) == 0, "no damaged frame");
    apb_read(REG_IRQ_STATUS, data);
    check(!data[E2E_IRQ_TR_OVERFLOW], "no repacker overflow");
    check(!data[E2E_IRQ_FRAME_UNLOCK], "frame lock never lost");
    apb_read(REG_E2E_TR_OVERFLOW_COUNT, data);
    check(longint'(data[15:0]) == overflows_before, $sformatf("TR_OVERFLOW_COUNT %0d", data[15:0]));
    apb_read(REG_STATUS, data);
    check(data[E2E_STATUS_FRAME_LOCK], "frame lock held");
    apb_read(REG_E2E_TR_CLOCK_OFFSET, data);
    clock_ppm = real'($signed(data)) * 1.0e6 / (33554432.0 * real'(LANES));
    $display("e2e: clock offset %.1f ppm for %.1f ppm, BER X %.3e Y %.3e", clock_ppm, ppm,
             fd_fec_check_ber(0), fd_fec_check_ber(1));
    check(clock_ppm > ppm - 25.0 && clock_ppm < ppm + 25.0,
          $sformatf("clock offset %.1f ppm follows the channel's %.1f ppm", clock_ppm, ppm));
    e2e_active = 1'b0;
  endtask

  // Clean channel with a rotation and DGD, restarted from reset
  task automatic e2e_restart(input real theta, input real dgd, input int channel_seed,
                             input bit hidden_headers = 1'b0);
    int start_symbol;
    // The FEC port falls idle once the input stops, so the reset does not meet a valid word
    e2e_active = 1'b0;
    apb_idle(400);
    model_on = 1'b0;
    reset_slice(4);
    start_symbol = int'($urandom_range(FRAME_LEN - 1));
    $display("e2e: channel seed %0d, first symbol %0d, rotation %.2f rad, DGD %.2f symbol",
             channel_seed, start_symbol, theta, dgd);
    fd_channel_defaults();
    fd_channel_set_format(0);
    fd_channel_set_spacing(E2E_SPACING);
    fd_channel_set_start_symbol(start_symbol);
    fd_channel_set_snr_db(12.0);
    fd_channel_set_jones(theta, 0.3, 0.0);
    if (dgd != 0.0) fd_channel_set_dgd(dgd, 0.0);
    // Other known-symbol seeds in the transmitter leave the frame synchronizer nothing to find
    if (hidden_headers) fd_channel_set_seeds(E2E_SEED_X ^ 'h5A5A, E2E_SEED_Y ^ 'h5A5A);
    fd_channel_set_idle_ppm(400.0);
    void'(fd_channel_init(LANES, channel_seed));
    apb_idle(8);
    e2e_start();
  endtask

  // Both outputs carry their own polarization: one clean frame each, decided correctly
  task automatic e2e_outputs_separate(input string what);
    fd_fec_check_init(LANES);
    e2e_monitor = 1'b1;
    apb_idle(5 * FRAME_LEN / LANES / 2);
    e2e_monitor = 1'b0;
    check(fd_fec_check_count(FEC_SYNCS) == 1 && fd_fec_check_count(FEC_FRAMES_CLEAN) >= 1,
          $sformatf("%s: frames found on the FEC port", what));
    check(fd_fec_check_ber(0) < 1.0e-2 && fd_fec_check_ber(1) < 1.0e-2,
          $sformatf("%s: both outputs separate, BER X %.2e Y %.2e", what, fd_fec_check_ber(0),
                    fd_fec_check_ber(1)));
  endtask

  // Same-header pulses and marked blocks at the equalizer input
  longint e2e_same_headers;
  longint e2e_eq_markers;
  int e2e_eq_marker_seq;
  always @(negedge clk) begin
    if (rst_n === 1'b1 && dut.fs_ctrl_status.same_header === 1'b1) e2e_same_headers++;
    if (rst_n === 1'b1 && dut.tr_eq_valid === 1'b1 && dut.tr_eq_tag.commit === 1'b1) begin
      e2e_eq_markers++;
      e2e_eq_marker_seq = int'(dut.tr_eq_tag.seq);
    end
  end

  // Equalizer outputs kept for the cross-correlation of X and Y
  bit e2e_collect;
  real e2e_output_re[2][$];
  real e2e_output_im[2][$];
  always @(negedge clk) begin
    if (e2e_collect && rst_n === 1'b1 && dut.eq_foe_valid === 1'b1) begin
      for (int lane = 0; lane < LANES; lane++) begin
        e2e_output_re[0].push_back(real'($signed(dut.eq_foe_block.x[lane].re)));
        e2e_output_im[0].push_back(real'($signed(dut.eq_foe_block.x[lane].im)));
        e2e_output_re[1].push_back(real'($signed(dut.eq_foe_block.y[lane].re)));
        e2e_output_im[1].push_back(real'($signed(dut.eq_foe_block.y[lane].im)));
      end
    end
  end

  // Largest squared normalized correlation of X with Y over lags of −7 to 7 symbols, taken over
  // the equalizer outputs of the next quarter frame. Near 1 when both carry one source.
  task automatic e2e_cross_correlation(output real peak, output int peak_lag);
    int symbols;
    for (int p = 0; p < 2; p++) begin
      e2e_output_re[p].delete();
      e2e_output_im[p].delete();
    end
    e2e_collect = 1'b1;
    apb_idle(FRAME_LEN / LANES / 4);
    e2e_collect = 1'b0;
    symbols = e2e_output_re[0].size();
    check(symbols >= FRAME_LEN / 8, $sformatf("%0d equalizer output symbols for the correlation", symbols));
    peak = 0.0;
    peak_lag = 0;
    for (int lag = -7; lag <= 7; lag++) begin
      real sum_re;
      real sum_im;
      real power_x;
      real power_y;
      real value;
      sum_re = 0.0;
      sum_im = 0.0;
      power_x = 0.0;
      power_y = 0.0;
      for (int n = 7; n < symbols - 7; n++) begin
        real x_re;
        real x_im;
        real y_re;
        real y_im;
        x_re = e2e_output_re[0][n];
        x_im = e2e_output_im[0][n];
        y_re = e2e_output_re[1][n+lag];
        y_im = e2e_output_im[1][n+lag];
        sum_re += x_re * y_re + x_im * y_im;
        sum_im += x_im * y_re - x_re * y_im;
        power_x += x_re * x_re + x_im * x_im;
        power_y += y_re * y_re + y_im * y_im;
      end
      value = power_x > 0.0 && power_y > 0.0 ?
          (sum_re * sum_re + sum_im * sum_im) / (power_x * power_y) : 0.0;
      if (value > peak) begin
        peak = value;
        peak_lag = lag;
      end
    end
  endtask

  // Rotation sweep through CMA with the guard on: each angle acquires and locks
  task automatic e2e_rotation_sweep(input real dgd);
    int angles;
    int corrections;
    bit locked;
    real theta;
    if (!$value$plusargs("angles=%d", angles)) angles = 8;
    watchdog_limit = cycle + longint'(angles) * 16 * FRAME_LEN / LANES * 2;
    for (int k = 0; k < angles; k++) begin
      theta = real'(k) * E2E_PI / (2.0 * real'(angles));
      e2e_restart(theta, dgd, seed + k);
      apb_write(REG_E2E_TR_CONTROL, E2E_TR_ACQUIRE);
      apb_write(REG_E2E_FRAME_FORMAT, {16'h0, 8'(E2E_SPACING), 8'h0});
      e2e_commit();
      e2e_wait_lock(8, locked, corrections);
      e2e_show_state("after acquisition");
      check(locked, $sformatf("rotation %.1f degrees, DGD %.2f symbol: frame lock after %0d corrections",
                              theta * 180.0 / E2E_PI, dgd, corrections));
      if (locked) e2e_outputs_separate($sformatf("rotation %.1f degrees", theta * 180.0 / E2E_PI));
    end
    e2e_active = 1'b0;
  endtask

  // Lagged singularity through CMA: the frame synchronizer finds one header on both outputs and
  // control reloads the Y row with a commit of its own. The guard is turned off, because it would
  // separate the outputs before a header arrives. It is on from reset until the test's commit
  // lands, and its reloads of that time are read before the headers return and must not grow.
  task automatic e2e_reload();
    int corrections;
    int lag;
    bit locked;
    bit reported;
    real peak;
    longint markers_before;
    longint header_count;
    logic [15:0] guard_count;
    logic [31:0] data;
    bit meet;
    bit met;
    int meet_offset;
    watchdog_limit = cycle + longint'(40) * FRAME_LEN / LANES * 2;
    e2e_same_headers = 0;
    e2e_lagged = 1'b1;
    e2e_ramp_start = longint'(1) << 60;
    e2e_ramp_cycles = 2 * FRAME_LEN / LANES;
    for (int i = 0; i < E2E_LAG_SAMPLES; i++) begin
      e2e_lag_i[i] = 0;
      e2e_lag_q[i] = 0;
    end
    e2e_restart(0.0, 0.0, seed, 1'b1);
    apb_write(REG_IRQ_ENABLE, 32'(1 << E2E_IRQ_EQ_HEADER));
    apb_write(REG_E2E_EQ_CONTROL, 32'h0000_0040);
    apb_write(REG_E2E_TR_CONTROL, E2E_TR_ACQUIRE);
    apb_write(REG_E2E_FRAME_FORMAT, {16'h0, 8'(E2E_SPACING), 8'h0});
    e2e_commit();

    // One source for a frame, the Y source fading in over two, then a frame at full share
    e2e_ramp_start = cycle + FRAME_LEN / LANES;
    apb_idle(3 * FRAME_LEN / LANES);
    e2e_cross_correlation(peak, lag);
    $display("e2e: before the headers, X and Y correlate %.4f at lag %0d", peak, lag);
    check(peak > 0.5, $sformatf("stimulus: both outputs carry one source, %.4f at lag %0d", peak,
                                lag));
    check(e2e_same_headers == 0, "no same-header report while the headers are hidden");
    apb_read(REG_E2E_EQ_SINGULARITY_COUNT, data);
    guard_count = data[15:0];
    $display("e2e: %0d guard reloads before the test's commit turned the guard off", guard_count);
    check(data[31:16] == 0,
          $sformatf("no same-header reload before the headers, EQ_SINGULARITY_COUNT 0x%08x", data));
    check(irq === 1'b0, "irq low before the headers");

    // Headers back: a same-header pulse, then control's own commit with the reload. With
    // +reload_meet a software commit meets the report: one that starts before control sees it
    // leaves the reload to a commit of its own, one that starts after it carries the reload.
    markers_before = e2e_eq_markers;
    fd_channel_set_seeds(E2E_SEED_X, E2E_SEED_Y);
    reported = 1'b0;
    meet = $value$plusargs("reload_meet=%d", meet_offset);
    if (meet) begin
      reload_meet(meet_offset, cycle + 3 * FRAME_LEN / LANES, met);
      check(met, "a software commit meets the same-header report");
    end
    for (int i = 0; i < 3 * FRAME_LEN / LANES / 64 && !reported; i++) begin
      apb_idle(64);
      reported = irq === 1'b1;
    end
    apb_idle(FRAME_LEN / LANES / 4);
    $display("e2e: %0d same-header pulses, %0d markers, the last on block %0d, model reload on %0d",
             e2e_same_headers, e2e_eq_markers - markers_before, e2e_eq_marker_seq,
             fd_top_dpi_eq_header_reload_seq());
    check(reported, "irq on EQ_HEADER after the headers return");
    check(e2e_same_headers >= 1, "same-header report from the frame synchronizer");
    check(e2e_eq_markers - markers_before == (meet && meet_offset >= 0 ? 2 : 1), $sformatf(
          "%0d marked blocks from the commits around the report", e2e_eq_markers - markers_before));
    check(fd_top_dpi_eq_header_reloads() == 1 &&
              fd_top_dpi_eq_header_reload_seq() == e2e_eq_marker_seq,
          $sformatf("reload taken on the marked block %0d in the model too", e2e_eq_marker_seq));
    apb_read(REG_E2E_EQ_SINGULARITY_COUNT, data);
    header_count = longint'(data[31:16]);
    $display("e2e: guard reloads %0d, same-header reloads %0d", data[15:0], data[31:16]);
    check(data[31:16] == 1 && data[15:0] == guard_count,
          "one same-header reload counted, no guard reload");
    apb_read(REG_IRQ_STATUS, data);
    check(data[E2E_IRQ_EQ_HEADER], "IRQ_STATUS.EQ_HEADER set");
    apb_read(REG_STATUS, data);
    check(!data[E2E_STATUS_RELOAD_PENDING], "no reload pending after the reload commit");

    e2e_cross_correlation(peak, lag);
    $display("e2e: after the reload, X and Y correlate %.4f at lag %0d", peak, lag);
    check(peak < 0.1, $sformatf("outputs no longer carry one source, %.4f at lag %0d", peak, lag));
    e2e_wait_lock(8, locked, corrections);
    check(locked, $sformatf("frame lock after the reload and %0d corrections", corrections));
    if (locked) e2e_outputs_separate("after the same-header reload");
    apb_read(REG_E2E_EQ_SINGULARITY_COUNT, data);
    check(longint'(data[31:16]) == header_count && data[15:0] == guard_count,
          "no further reload once separated");

    // A software reload is an ordinary commit and is not counted. It rebuilds the Y row about
    // the X row's timing, which drops an earlier Y-row shift, so the slice may need another
    // acquisition step afterwards. Four frames let the flywheel drop a stale lock first.
    apb_read(REG_E2E_EQ_SINGULARITY_COUNT, data);
    header_count = longint'(data[31:16]);
    apb_write(REG_E2E_EQ_COMMAND, 32'h4);
    e2e_commit();
    apb_idle(4 * FRAME_LEN / LANES);
    apb_read(REG_STATUS, data);
    check(!data[E2E_STATUS_RELOAD_PENDING], "no reload pending after a software reload");
    apb_read(REG_E2E_EQ_SINGULARITY_COUNT, data);
    check(longint'(data[31:16]) == header_count, "software reload not counted as a same-header one");
    e2e_wait_lock(8, locked, corrections);
    check(locked, $sformatf("frame lock after a software reload and %0d corrections", corrections));
    if (locked) e2e_outputs_separate("after a software reload");
    e2e_active = 1'b0;
    e2e_lagged = 1'b0;
  endtask

  // The noise-free channel run of tb_top, held to the theory at the ADC quantization noise.
  // An 8-bit ADC at 32 LSB RMS per tributary leaves an SNR of 10·log10(12·32²) = 40.9 dB, so
  // the bound is practically zero errors.
  task automatic e2e_end_to_end_channel();
    real bound;
    test_end_to_end(1'b1);
    bound = fd_channel_theory_ber(0, 10.0 * $log10(12.0 * 32.0 * 32.0) - 1.0);
    check(fd_fec_check_ber(0) <= bound && fd_fec_check_ber(1) <= bound,
          $sformatf("BER X %.3e Y %.3e within bound %.3e", fd_fec_check_ber(0), fd_fec_check_ber(1),
                    bound));
  endtask

  task automatic e2e_run(input string name, output bit known);
    known = 1'b1;
    case (name)
      "e2e_qpsk": e2e_tracking(0, 9.0);
      "e2e_16qam": e2e_tracking(1, 16.0);
      "e2e_overflow": e2e_overflow();
      "e2e_ppm_plus": e2e_long_ppm(100.0);
      "e2e_ppm_minus": e2e_long_ppm(-100.0);
      "e2e_rotation": e2e_rotation_sweep(0.0);
      "e2e_rotation_dgd": e2e_rotation_sweep(1.0);
      "e2e_rotation_dgd_half": e2e_rotation_sweep(0.5);
      "e2e_reload": e2e_reload();
      "e2e_end_to_end_channel": e2e_end_to_end_channel();
      default: known = 1'b0;
    endcase
  endtask
