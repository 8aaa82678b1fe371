// Hitless reconfiguration in traffic, included in tb_top after tb_top_e2e.svh

  import "DPI-C" function void fd_channel_set_phase_step(input int index, input real turns);
  import "DPI-C" function int fd_channel_tx_index();
  import "DPI-C" function void fd_top_dpi_held_record(input int on);
  import "DPI-C" function void fd_top_dpi_held_sequence();
  import "DPI-C" function void fd_top_dpi_held_lead(input int frames);
  import "DPI-C" function void fd_top_dpi_held_landing(input longint frame, input int format,
                                                       input int cpr, input int beta);
  import "DPI-C" function void fd_top_dpi_held_main(input int on);
  import "DPI-C" function longint fd_top_dpi_held_hits(input int guard, input int report_limit);
  import "DPI-C" function longint fd_top_dpi_held_check(input int guard, input int report_limit);

  localparam logic [11:0] REG_RECONFIG_FRAME_CPR = 12'h250;
  localparam logic [11:0] REG_RECONFIG_SLIP_COUNT = 12'h324;
  localparam int RECONFIG_IRQ_FRAME_UNLOCK = 3;
  localparam int RECONFIG_IRQ_SLIP = 7;
  localparam int FEC_FORMAT_ERRORS = 10;
  localparam int FEC_BITS_X = 11;
  localparam int FEC_BITS_Y = 12;
  localparam int FEC_BIT_ERRORS_X = 13;
  localparam int FEC_BIT_ERRORS_Y = 14;
  localparam int RECONFIG_BLIND_BIT = 16;

  // Every configuration of the runs is error-free on its own at this SNR on the model, except the
  // 64QAM window of N = 3 (known issues)
  localparam real RECONFIG_SNR_DB = 36.0;
  // Two 100 kHz lasers at 42.67 GBd, as the 64QAM accuracy target
  localparam real RECONFIG_LINEWIDTH = 2.34e-6;
  localparam int RECONFIG_BETA = 4000000;
  // Largest hitless dispersion step at LANES = 16 (datapath specification, Reconfiguration in
  // traffic)
  localparam int RECONFIG_CD_STEP = RECONFIG_BETA / 20;
  localparam real RECONFIG_FREQUENCY = 0.002;
  // M = 1, N = 15, two ML stages, 16 test angles, rectangular, as the 64QAM accuracy target
  localparam logic [31:0] RECONFIG_CPR = 32'h0000_12F1;
  // The pilot interval that holds the last pilot of a frame at S = 32 and the first header group
  // of the next frame
  localparam int RECONFIG_STEP_INDEX = FRAME_LEN - 24;
  // Payload symbols on either side of a landing, and of the compensator's switch in a dispersion
  // change, whose bit errors are not hits
  localparam int RECONFIG_GUARD = 512;
  // Frames of input blocks by which each replay of the held reference adopts its configuration
  // ahead of the sequence's commit
  localparam int RECONFIG_HELD_LEAD = 1;

  typedef struct {
    int format;
    int spacing;
    logic [31:0] cpr;
    int beta;
    bit blind;
  } reconfig_t;

  reconfig_t reconfig_now;
  int reconfig_commits;

  function automatic logic [31:0] reconfig_format_word(input reconfig_t next);
    logic [31:0] data;
    data = {16'h0, 8'(next.spacing), 6'h0, 2'(next.format)};
    data[RECONFIG_BLIND_BIT] = next.blind;
    return data;
  endfunction

  // Channel of the end-to-end tests with lasers that 64QAM tolerates
  function automatic void reconfig_channel(input real snr_db, input real linewidth);
    int start_symbol;
    start_symbol = int'($urandom_range(FRAME_LEN - 1));
    $display("reconfig: channel seed %0d, first symbol %0d", seed, start_symbol);
    fd_channel_defaults();
    fd_channel_set_format(0);
    fd_channel_set_spacing(E2E_SPACING);
    fd_channel_set_start_symbol(start_symbol);
    fd_channel_set_snr_db(snr_db);
    fd_channel_set_clock_ppm(20.0);
    fd_channel_set_cd_beta(real'(RECONFIG_BETA));
    fd_channel_set_freq_offset(RECONFIG_FREQUENCY);
    fd_channel_set_linewidth(linewidth, linewidth);
    fd_channel_set_jones(0.4, 0.3, 0.0);
    fd_channel_set_idle_ppm(400.0);
    void'(fd_channel_init(LANES, seed));
  endfunction

  // Frame lock, slip and commit state that every step must keep
  task automatic reconfig_check_state(input string what);
    logic [31:0] data;
    apb_read(REG_STATUS, data);
    check(data[E2E_STATUS_FRAME_LOCK], $sformatf("%s: frame lock held", what));
    check(!data[ST_BUSY], $sformatf("%s: commit finished", what));
    apb_read(REG_IRQ_STATUS, data);
    check(!data[RECONFIG_IRQ_FRAME_UNLOCK], $sformatf("%s: frame lock never lost", what));
    check(fd_fec_check_count(FEC_FLUSHES) == 0, $sformatf("%s: no flush", what));
    check(fd_fec_check_count(FEC_FRAMES_DAMAGED) == 0, $sformatf("%s: no damaged frame", what));
    check(fd_fec_check_count(FEC_ACCOUNTING_ERRORS) == 0,
          $sformatf("%s: symbol accounting", what));
    check(fd_fec_check_count(FEC_FORMAT_ERRORS) == 0, $sformatf("%s: LLR fields of the format", what));
    check(fd_fec_check_count(FEC_LOST_SYMBOLS) == 0, $sformatf("%s: no symbol lost", what));
  endtask

  function automatic longint reconfig_bit_errors();
    return fd_fec_check_count(FEC_BIT_ERRORS_X) + fd_fec_check_count(FEC_BIT_ERRORS_Y);
  endfunction

  // One commit that lands on the channel's next frame. The shadows and the channel change while
  // the transmitter is in the first half of a frame, so the marker reaches the frame
  // synchronizer inside the same frame and the new copy starts at the next frame start on both
  // sides. With step set, the channel turns by a quarter turn near the end of the frame, so the
  // commit lands inside the slip's pilot interval.
  task automatic reconfig_step(input reconfig_t next, input bit step, input string what);
    bit reached;
    longint limit;
    longint frame;
    longint errors_before;
    logic [31:0] slips_before;
    logic [31:0] slips_after;
    logic [31:0] data;
    wait_status_bit(ST_BUSY, 1'b0, 4000, reached);
    check(reached, $sformatf("%s: no commit busy before the step", what));
    limit = cycle + 2 * FRAME_LEN / LANES;
    while (!(fd_channel_tx_index() >= FRAME_LEN / 4 && fd_channel_tx_index() < FRAME_LEN / 2) &&
           cycle < limit)
      apb_idle(1);
    frame = fd_channel_tx_frames() + 1;
    apb_read(REG_RECONFIG_SLIP_COUNT, slips_before);
    errors_before = reconfig_bit_errors();
    data = reconfig_format_word(next);
    fd_top_dpi_held_landing(frame, int'(data), int'(next.cpr), next.beta);
    apb_write(REG_E2E_FRAME_FORMAT, data);
    apb_write(REG_RECONFIG_FRAME_CPR, next.cpr);
    apb_write(REG_CDC_BETA, next.beta);
    fd_channel_set_format(next.format);
    fd_channel_set_spacing(next.spacing);
    fd_channel_set_blind(int'(next.blind));
    if (step) begin
      apb_write(REG_IRQ_STATUS, 32'(1 << RECONFIG_IRQ_SLIP));
      fd_channel_set_phase_step(RECONFIG_STEP_INDEX, 0.25);
    end
    check(fd_channel_tx_frames() == frame - 1 && fd_channel_tx_index() < FRAME_LEN / 2 + 512,
          $sformatf("%s: shadows written in the frame before the change", what));
    apb_write(REG_COMMIT, 32'h1);
    fd_top_dpi_commit_copy(0);
    reconfig_commits++;
    $display("reconfig: %s, format %0d, S %0d, blind %0d, FRAME_CPR 0x%04x, beta %0d from frame %0d at cycle %0d",
             what, next.format, next.spacing, next.blind, next.cpr[15:0], next.beta, frame, cycle);

    // Two whole frames in the new configuration
    while (fd_channel_tx_frames() < frame + 2 && cycle < limit + 4 * FRAME_LEN / LANES)
      apb_idle(16);
    apb_idle(FRAME_LEN / LANES / 2);
    reconfig_check_state(what);
    $display("reconfig: %s: %0d bit errors since the shadows were written", what,
             reconfig_bit_errors() - errors_before);
    reconfig_now = next;
    if (step) begin
      apb_read(REG_RECONFIG_SLIP_COUNT, slips_after);
      apb_read(REG_IRQ_STATUS, data);
      $display("reconfig: slips X %0d, Y %0d, bit errors %0d in the step", 16'(slips_after[15:0] -
                                                                             slips_before[15:0]),
               16'(slips_after[31:16] - slips_before[31:16]), reconfig_bit_errors() - errors_before);
      check(slips_after[15:0] != slips_before[15:0] && slips_after[31:16] != slips_before[31:16],
            $sformatf("%s: a slip corrected on both polarizations", what));
      check(data[RECONFIG_IRQ_SLIP], $sformatf("%s: IRQ_STATUS.CPR_SLIP set", what));
      // The quarter turn is wrong at most until the slip's reference, one pilot interval of
      // QPSK symbols across the frame boundary
      check(reconfig_bit_errors() - errors_before <= longint'(2 * 2 * (E2E_SPACING + 16)),
            $sformatf("%s: %0d bit errors, no more than one pilot interval", what,
                      reconfig_bit_errors() - errors_before));
    end
  endtask

  // Acquisition in QPSK from a reset that the held reference replays, then tracking with the
  // FEC checker keeping the run's own bit errors
  task automatic reconfig_begin(input int frames, output bit locked);
    int lead;
    if (!$value$plusargs("held_lead=%d", lead)) lead = RECONFIG_HELD_LEAD;
    fd_top_dpi_held_lead(lead);
    fd_top_dpi_held_record(1);
    reset_slice(4);
    apb_idle(4);
    reconfig_channel(RECONFIG_SNR_DB, RECONFIG_LINEWIDTH);
    watchdog_limit = cycle + longint'(frames) * FRAME_LEN / LANES * 2;
    e2e_start();
    apb_write(REG_RECONFIG_FRAME_CPR, RECONFIG_CPR);
    e2e_acquire(0, RECONFIG_BETA, RECONFIG_FREQUENCY, locked);
    if (!locked) return;
    reconfig_now = '{format: 0, spacing: E2E_SPACING, cpr: RECONFIG_CPR, beta: RECONFIG_BETA,
                     blind: 1'b0};
    reconfig_commits = 0;
    fd_top_dpi_held_sequence();
    fd_top_dpi_held_landing(-1, int'(reconfig_format_word(reconfig_now)), int'(reconfig_now.cpr),
                            reconfig_now.beta);
    apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);

    fd_fec_check_init(LANES);
    fd_top_dpi_held_main(1);
    e2e_monitor = 1'b1;
    apb_idle(2 * FRAME_LEN / LANES);
    reconfig_check_state("before the first step");
  endtask

  // Every bit error of the run outside the guards is a hit. The held reference replays only the
  // landings with hits, to name the first symbol in which the run and the configuration held
  // alone differ. The replays run in the model alone and leave it in their own state, so nothing
  // may follow them.
  task automatic reconfig_hit_check();
    longint hits;
    longint differ;
    fd_top_dpi_held_main(0);
    model_on = 1'b0;
    e2e_active = 1'b0;
    hits = fd_top_dpi_held_hits(RECONFIG_GUARD, 20);
    check(hits == 0, $sformatf("%0d bit errors outside the guard of %0d payload symbols", hits,
                               RECONFIG_GUARD));
    differ = fd_top_dpi_held_check(RECONFIG_GUARD, 20);
    check(differ == 0, $sformatf("%0d symbols in which the unchanged replay differs from the run",
                                 differ));
  endtask

  task automatic reconfig_run_all();
    bit locked;
    int frames;
    longint bits;
    longint slip_errors;
    reconfig_t next;
    int formats[6] = '{1, 2, 0, 2, 1, 0};
    int spacings[3] = '{16, 128, 32};
    // ML stages 0 and 1, N = 3, triangular, then back
    logic [31:0] settings[5] = '{
        32'h0000_10F1, 32'h0000_11F1, 32'h0000_1231, 32'h0000_32F1, 32'h0000_12F1
    };
    reconfig_begin(96, locked);
    if (!locked) return;

    // Every ordered pair of formats: QPSK, 16QAM, 64QAM, QPSK, 64QAM, 16QAM, QPSK
    for (int k = 0; k < 6; k++) begin
      next = reconfig_now;
      next.format = formats[k];
      reconfig_step(next, 1'b0, $sformatf("format %0d to %0d", reconfig_now.format, formats[k]));
    end

    // Pilot spacing in 16QAM, at both ends of the range
    for (int k = 0; k < 3; k++) begin
      next = reconfig_now;
      next.format = 1;
      next.spacing = spacings[k];
      reconfig_step(next, 1'b0, $sformatf("spacing %0d to %0d", reconfig_now.spacing, spacings[k]));
    end

    // ML stages in 16QAM, window and shape in 64QAM. 64QAM without an ML stage decides on the
    // search's grid of angles alone, which makes bit errors of its own at the SNR of this channel.
    for (int k = 0; k < 5; k++) begin
      next = reconfig_now;
      next.format = k < 2 ? 1 : 2;
      next.cpr = settings[k];
      reconfig_step(next, 1'b0, $sformatf("FRAME_CPR 0x%04x to 0x%04x", reconfig_now.cpr[15:0],
                                          settings[k][15:0]));
    end

    // Dispersion by the hitless step in both directions, which the equalizer follows
    next = reconfig_now;
    next.beta = RECONFIG_BETA + RECONFIG_CD_STEP;
    reconfig_step(next, 1'b0, "dispersion one step high");
    next.beta = RECONFIG_BETA;
    reconfig_step(next, 1'b0, "dispersion back from high");
    next.beta = RECONFIG_BETA - RECONFIG_CD_STEP;
    reconfig_step(next, 1'b0, "dispersion one step low");
    next.beta = RECONFIG_BETA;
    reconfig_step(next, 1'b0, "dispersion back from low");

    // QPSK, blind mode on and off, then a commit to 64QAM that lands in a cycle slip
    next = reconfig_now;
    next.format = 0;
    reconfig_step(next, 1'b0, "format 2 to 0 before the slip");
    next.blind = 1'b1;
    reconfig_step(next, 1'b0, "blind 0 to 1");
    next.blind = 1'b0;
    reconfig_step(next, 1'b0, "blind 1 to 0");
    slip_errors = reconfig_bit_errors();
    next.format = 2;
    reconfig_step(next, 1'b1, "format 0 to 2 in a slip");
    slip_errors = reconfig_bit_errors() - slip_errors;
    apb_idle(FRAME_LEN / LANES);
    e2e_monitor = 1'b0;
    fd_fec_check_report();

    bits = fd_fec_check_count(FEC_BITS_X) + fd_fec_check_count(FEC_BITS_Y);
    $display("reconfig: %0d commits, %0d bits, %0d bit errors (%0d in the slip)", reconfig_commits,
             bits, reconfig_bit_errors(), slip_errors);
    check(fd_fec_check_count(FEC_SYNCS) == 1, "FEC checker found the transmitted frames once");
    if (!$value$plusargs("frames=%d", frames)) frames = 2 * reconfig_commits;
    check(fd_fec_check_count(FEC_FRAMES_CLEAN) >= longint'(frames),
          $sformatf("%0d clean frames checked", fd_fec_check_count(FEC_FRAMES_CLEAN)));
    check(fd_fec_check_errors() == 0, "FEC word format");
    reconfig_check_state("end of the run");
    reconfig_hit_check();
  endtask

  // One commit of each kind: format with pilot spacing, ML stages with the window length and
  // shape and the dispersion, format with blind mode on, blind mode off, and QPSK to 64QAM in a
  // cycle slip
  task automatic reconfig_run_short();
    bit locked;
    reconfig_t next;
    reconfig_begin(48, locked);
    if (!locked) return;

    next = reconfig_now;
    next.format = 2;
    next.spacing = 16;
    reconfig_step(next, 1'b0, "format 0 to 2, S 32 to 16");
    next.cpr = 32'h0000_3131;
    next.beta = RECONFIG_BETA + RECONFIG_CD_STEP;
    reconfig_step(next, 1'b0, "one ML stage, N = 3, triangular, dispersion one step high");
    next.format = 0;
    next.blind = 1'b1;
    reconfig_step(next, 1'b0, "format 2 to 0, blind 0 to 1");
    next.blind = 1'b0;
    reconfig_step(next, 1'b0, "blind 1 to 0");
    next.format = 2;
    reconfig_step(next, 1'b1, "format 0 to 2 in a slip");
    apb_idle(FRAME_LEN / LANES);
    e2e_monitor = 1'b0;
    fd_fec_check_report();
    $display("reconfig: %0d commits, %0d bits, %0d bit errors", reconfig_commits,
             fd_fec_check_count(FEC_BITS_X) + fd_fec_check_count(FEC_BITS_Y), reconfig_bit_errors());
    check(fd_fec_check_count(FEC_SYNCS) == 1, "FEC checker found the transmitted frames once");
    check(fd_fec_check_count(FEC_FRAMES_CLEAN) >= longint'(2 * reconfig_commits),
          $sformatf("%0d clean frames checked", fd_fec_check_count(FEC_FRAMES_CLEAN)));
    check(fd_fec_check_errors() == 0, "FEC word format");
    reconfig_check_state("end of the run");
    reconfig_hit_check();
  endtask

  // Blind mode switched on and off in traffic, alone and together with a format change. Each
  // commit must be hitless: lock held, exact accounting, no flush and no slip flag, since the slip
  // check is suspended across the change. At this SNR the only bit errors the change may cost are
  // those of the last (1 + L) N payload symbols of the old frame, whose windows mix the two modes,
  // and of the first payload symbol of a blind frame, decoded against the fixed reference.
  localparam int RECONFIG_BLIND_MIXED = (1 + 2) * 15;
  localparam real RECONFIG_BLIND_SNR_DB = 30.0;
  localparam real RECONFIG_BLIND_LINEWIDTH = 2.5e-6;

  function automatic int reconfig_bits(input int format);
    return format == 2 ? 6 : format == 1 ? 4 : 2;
  endfunction

  task automatic reconfig_blind_run();
    bit locked;
    longint errors;
    logic [31:0] slips_before;
    logic [31:0] slips_after;
    int allowed;
    reconfig_t next;
    // QPSK into blind and back, then 16QAM into blind with the format and back
    int formats[4] = '{0, 0, 1, 1};
    bit blinds[4] = '{1'b1, 1'b0, 1'b1, 1'b0};
    reconfig_channel(RECONFIG_BLIND_SNR_DB, RECONFIG_BLIND_LINEWIDTH);
    watchdog_limit = cycle + longint'(40) * FRAME_LEN / LANES * 2;
    e2e_start();
    apb_write(REG_RECONFIG_FRAME_CPR, RECONFIG_CPR);
    e2e_acquire(0, RECONFIG_BETA, RECONFIG_FREQUENCY, locked);
    if (!locked) return;
    reconfig_now = '{format: 0, spacing: E2E_SPACING, cpr: RECONFIG_CPR, beta: RECONFIG_BETA,
                     blind: 1'b0};
    reconfig_commits = 0;
    apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);

    fd_fec_check_init(LANES);
    e2e_monitor = 1'b1;
    apb_idle(2 * FRAME_LEN / LANES);
    reconfig_check_state("before the first step");

    for (int k = 0; k < 4; k++) begin
      string what;
      next = reconfig_now;
      next.format = formats[k];
      next.blind = blinds[k];
      what = $sformatf("blind %0d to %0d, format %0d to %0d", reconfig_now.blind, blinds[k],
                       reconfig_now.format, formats[k]);
      allowed = 2 * (RECONFIG_BLIND_MIXED * reconfig_bits(reconfig_now.format) +
                     (blinds[k] ? reconfig_bits(formats[k]) : 0));
      apb_read(REG_RECONFIG_SLIP_COUNT, slips_before);
      errors = reconfig_bit_errors();
      reconfig_step(next, 1'b0, what);
      apb_read(REG_RECONFIG_SLIP_COUNT, slips_after);
      check(slips_after == slips_before, $sformatf(
            "%s: no slip flag across the change, CPR_SLIP_COUNT 0x%08x then 0x%08x", what,
            slips_before, slips_after));
      check(reconfig_bit_errors() - errors <= longint'(allowed), $sformatf(
            "%s: %0d bit errors, at most %0d at the change", what, reconfig_bit_errors() - errors,
            allowed));
    end
    apb_idle(FRAME_LEN / LANES);
    e2e_monitor = 1'b0;
    fd_fec_check_report();
    $display("reconfig: %0d commits, %0d bits, %0d bit errors", reconfig_commits,
             fd_fec_check_count(FEC_BITS_X) + fd_fec_check_count(FEC_BITS_Y), reconfig_bit_errors());
    check(fd_fec_check_count(FEC_SYNCS) == 1, "FEC checker found the transmitted frames once");
    check(fd_fec_check_count(FEC_FRAMES_CLEAN) >= longint'(2 * reconfig_commits),
          $sformatf("%0d clean frames checked", fd_fec_check_count(FEC_FRAMES_CLEAN)));
    check(fd_fec_check_errors() == 0, "FEC word format");
    reconfig_check_state("end of the run");
    e2e_active = 1'b0;
  endtask

  task automatic reconfig_run(input string name, output bit known);
    known = 1'b1;
    case (name)
      "reconfig": reconfig_run_all();
      "reconfig_short": reconfig_run_short();
      "reconfig_blind": reconfig_blind_run();
      default: known = 1'b0;
    endcase
  endtask
