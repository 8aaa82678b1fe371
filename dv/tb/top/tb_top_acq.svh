// Acquisition sequencer from reset on the seeded channel, included in tb_top after the scan tests

  import "DPI-C" function int fd_top_dpi_acq_status();
  import "DPI-C" function int fd_top_dpi_acq_restarts();
  import "DPI-C" function longint fd_top_dpi_inserts();
  import "DPI-C" function longint fd_top_dpi_inserts_pilot();

  localparam logic [11:0] REG_ACQ_STATUS = 12'h084;
  localparam logic [11:0] REG_ACQ_RESTARTS = 12'h088;
  localparam logic [11:0] REG_ACQ_LIMIT_DETECT = 12'h0A0;
  localparam logic [11:0] REG_ACQ_LIMIT_SCAN = 12'h0A4;
  localparam logic [11:0] REG_ACQ_LIMIT_FRAME = 12'h0B4;
  localparam int ACQ_STEPS = 10;
  localparam int ACQ_DETECT = 1;
  localparam int ACQ_SCAN = 2;
  localparam int ACQ_SEARCH = 5;
  localparam int ACQ_FRAME = 6;
  localparam int ACQ_DD = 9;
  localparam int IRQ_ACQ_FRAME_LOCK = 2;
  localparam int IRQ_ACQ_DONE = 10;
  localparam int IRQ_ACQ_TIMEOUT = 11;
  localparam int ST_ACQ_FRAME_LOCK = 3;
  localparam longint ACQ_LOCK_SYMBOLS = 64'd1 << 20;
  localparam logic signed [31:0] ACQ_FREQ_WORD_4GHZ = 32'sd402622394;
  localparam logic [11:0] REG_ACQ_FRAME_FORMAT = 12'h244;
  localparam logic [11:0] REG_ACQ_FOE_FREQ = 12'h31C;
  localparam logic [11:0] REG_ACQ_PM_CONTROL = 12'h400;
  localparam logic [11:0] REG_ACQ_PM_FOE_FREQ = 12'h408;
  localparam logic [11:0] REG_ACQ_SLIP_COUNT = 12'h324;
  localparam int ACQ_BLIND_BIT = 16;
  // One step of the fine search, in frequency word units
  localparam longint ACQ_FINE_STEP = 64'h6E978;

  string acq_step_name[ACQ_STEPS] = '{
      "OFF",
      "DETECT",
      "SCAN",
      "TIMING",
      "CMA",
      "SEARCH",
      "FRAME",
      "PILOT",
      "RDE",
      "DD"
  };

  bit acq_model_on;
  // Blind mode from the first commit of the sequencer (+acq_blind)
  bit acq_blind;

  import "DPI-C" function int fd_top_dpi_ctrl_cycle(
    input longint cycle,
    input int accepted,
    input int los,
    input int los_set
  );
  import "DPI-C" function int fd_top_dpi_commit_done_due(input longint cycle);

  // The model's step per cycle
  int acq_history[longint];

  // Step log: entry, the copy that carries the step's fields, its marked block and its end
  typedef struct {
    int step;
    longint entry_cycle;
    longint copy_cycle;
    longint marker_cycle;
    int marker_seq;
    longint done_cycle;
    longint symbols;
  } acq_entry_t;

  acq_entry_t acq_log[$];
  int acq_last_step;
  bit acq_marker_owed;
  bit acq_done_owed;
  longint acq_copies;
  longint acq_lock_symbols;
  longint acq_lock_cycle;
  longint acq_fec_words_seen;
  bit acq_lock_seen;
  bit acq_lock_previous;
  int acq_prepare_failures;
  int acq_done_failures;

  function automatic int acq_los_at(input longint at);
    return los_history.exists(at) ? int'(los_history[at]) : 1;
  endfunction

  // Whether the front end accepted a block in a cycle, from the driver's queue
  function automatic int acq_accepted_at(input longint at);
    int size;
    size = adc_accept_cycle.size();
    if (size > 0 && adc_accept_cycle[size-1] == at) return 1;
    if (size > 1 && adc_accept_cycle[size-2] == at) return 1;
    return 0;
  endfunction

  // Control cycle c = cycle - 1 runs in the model once its APB write and the units' status are
  // known. The model decides every commit's copy, marked block and end. A copy at the end of c
  // must show as ctrl_cdc_prepare in this cycle, and a commit_done pulse of the demapper in c
  // must be one the model expects control to see in c + 1.
  always @(negedge clk) begin
    #2ps;
    if (ctrl_cycle_on && rst_n === 1'b1) begin
      int step;
      int result;
      longint control_cycle;
      control_cycle = cycle - 1;
      result = fd_top_dpi_ctrl_cycle(control_cycle, acq_accepted_at(control_cycle),
                                     acq_los_at(control_cycle),
                                     int'(acq_los_at(control_cycle + 1) == 1 &&
                                          acq_los_at(control_cycle) == 0));
      if ((dut.ctrl_cdc_prepare === 1'b1) != result[0]) begin
        acq_prepare_failures++;
        check(1'b0, $sformatf("ctrl_cdc_prepare %0b in cycle %0d, the model copies a commit: %0b",
                              dut.ctrl_cdc_prepare, cycle, result[0]));
      end
      if ((dut.dm_ctrl_status.commit_done === 1'b1) != (fd_top_dpi_commit_done_due(cycle) != 0))
      begin
        acq_done_failures++;
        check(1'b0, $sformatf("commit_done %0b in cycle %0d, the model expects %0b",
                              dut.dm_ctrl_status.commit_done, cycle,
                              fd_top_dpi_commit_done_due(cycle) != 0));
      end
      if (result[0]) begin
        acq_copies++;
        if (acq_log.size() > 0 && acq_log[$].copy_cycle < 0 && acq_log[$].entry_cycle < control_cycle)
        begin
          acq_log[$].copy_cycle = control_cycle;
          acq_marker_owed = 1'b1;
          acq_done_owed = 1'b1;
        end
      end
      if (result[2] && acq_done_owed && acq_log.size() > 0) begin
        acq_log[$].done_cycle = control_cycle;
        acq_done_owed = 1'b0;
      end
      acq_history[cycle] = fd_top_dpi_acq_status();
      step = fd_top_dpi_acq_status() & 'hF;
      if (acq_model_on && step != acq_last_step) begin
        acq_entry_t entry;
        entry.step = step;
        entry.entry_cycle = control_cycle;
        entry.copy_cycle = -1;
        entry.marker_cycle = -1;
        entry.marker_seq = -1;
        entry.done_cycle = -1;
        entry.symbols = fd_channel_tx_symbols();
        acq_log.push_back(entry);
        acq_last_step = step;
        acq_marker_owed = 1'b0;
        acq_done_owed = 1'b0;
        if (acq_log.size() <= 64)
          $display("acq: cycle %0d step %s, %0d symbols sent", control_cycle, acq_step_name[step],
                   entry.symbols);
      end
    end
  end

  // Marked block of each step's commit, frame lock and FEC words
  always @(negedge clk) begin
    if (acq_model_on && rst_n === 1'b1) begin
      if (dut.fe_cdc_valid === 1'b1 && dut.fe_cdc_tag.commit === 1'b1 && acq_marker_owed &&
          acq_log.size() > 0) begin
        acq_log[$].marker_cycle = cycle;
        acq_log[$].marker_seq = int'(dut.fe_cdc_tag.seq);
        acq_marker_owed = 1'b0;
      end
      if (dut.fs_ctrl_status.lock === 1'b1 && !acq_lock_previous && !acq_lock_seen) begin
        acq_lock_seen = 1'b1;
        acq_lock_cycle = cycle;
        acq_lock_symbols = fd_channel_tx_symbols();
        $display("acq: frame lock at cycle %0d after %0d symbols", cycle, acq_lock_symbols);
      end
      if (fec_valid === 1'b1) acq_fec_words_seen++;
      acq_lock_previous = dut.fs_ctrl_status.lock === 1'b1;
    end
  end

  // Reads of the sequencer registers against the model, as it stood in the read's cycle
  task automatic acq_read_status(output logic [31:0] data);
    longint setup_cycle;
    apb_read(REG_ACQ_STATUS, data);
    setup_cycle = apb_last_access_cycle - 1;
    check(acq_history.exists(setup_cycle), $sformatf("model step known in cycle %0d", setup_cycle));
    if (acq_history.exists(setup_cycle))
      check(data == 32'(acq_history[setup_cycle]), $sformatf(
            "ACQ_STATUS 0x%08x in cycle %0d, the model gives 0x%08x", data, setup_cycle,
            acq_history[setup_cycle]));
  endtask

  task automatic acq_check_restarts(input int timeouts, input int los_restarts);
    logic [31:0] data;
    apb_read(REG_ACQ_RESTARTS, data);
    check(data == 32'(fd_top_dpi_acq_restarts()), $sformatf(
          "ACQ_RESTARTS 0x%08x, the model gives 0x%08x", data, fd_top_dpi_acq_restarts()));
    check(data[15:0] == 16'(timeouts) && data[31:16] == 16'(los_restarts), $sformatf(
          "ACQ_RESTARTS 0x%08x: %0d timeouts and %0d loss-of-signal restarts expected", data,
          timeouts, los_restarts));
  endtask

  // Waits until the sequencer reaches a step, polling ACQ_STATUS; returns 0 on the limit
  task automatic acq_wait_step(input int step, input longint limit, output bit reached);
    logic [31:0] data;
    reached = 1'b0;
    while (cycle < limit) begin
      acq_read_status(data);
      if (data[3:0] == 4'(step)) begin
        reached = 1'b1;
        break;
      end
      apb_idle(64);
    end
  endtask

  // QPSK channel of the acquisition tests
  function automatic void acq_channel(input real snr_db, input real beta, input real frequency,
                                      input real theta, input real dgd, input real ppm);
    int start_symbol;
    start_symbol = int'($urandom_range(FRAME_LEN - 1));
    fd_channel_defaults();
    fd_channel_set_format(0);
    fd_channel_set_blind(int'(acq_blind));
    fd_channel_set_spacing(E2E_SPACING);
    fd_channel_set_start_symbol(start_symbol);
    fd_channel_set_snr_db(snr_db);
    fd_channel_set_clock_ppm(ppm);
    fd_channel_set_cd_beta(beta);
    fd_channel_set_freq_offset(frequency);
    fd_channel_set_linewidth(1.0e-5, 1.0e-5);
    fd_channel_set_jones(theta, 0.3, 0.0);
    if (dgd != 0.0) fd_channel_set_dgd(dgd, 0.0);
    fd_channel_set_idle_ppm(400.0);
    void'(fd_channel_init(LANES, seed));
    $display("acq: channel seed %0d, first symbol %0d, beta %.0f, offset %.4f turns per symbol, rotation %.2f rad, DGD %.2f symbol, %.0f ppm",
             seed, start_symbol, beta, frequency, theta, dgd, ppm);
  endfunction

  // Every step from SCAN to DD has one copy carrying its fields, a marked block and an end
  function automatic void acq_check_log(input int from);
    int seen[ACQ_STEPS];
    for (int i = 0; i < ACQ_STEPS; i++) seen[i] = 0;
    for (int i = from; i < acq_log.size(); i++) begin
      acq_entry_t entry;
      entry = acq_log[i];
      $display("acq: %-6s entry %0d copy %0d marked block seq %0d at %0d, commit end %0d",
               acq_step_name[entry.step], entry.entry_cycle, entry.copy_cycle, entry.marker_seq,
               entry.marker_cycle, entry.done_cycle);
      seen[entry.step]++;
      if (entry.step == ACQ_DETECT || entry.step == ACQ_FRAME) continue;
      check(entry.copy_cycle > entry.entry_cycle && entry.marker_seq >= 0 &&
            entry.marker_cycle > entry.copy_cycle &&
            (entry.step == ACQ_DD || entry.done_cycle > entry.marker_cycle), $sformatf(
            "step %s at cycle %0d: commit copied, marked and finished", acq_step_name[entry.step],
            entry.entry_cycle));
    end
    for (int s = ACQ_SCAN; s <= ACQ_DD; s++)
      check(seen[s] >= 1, $sformatf("step %s entered", acq_step_name[s]));
  endfunction

  // Lock from reset, then tracking: accounting and the QPSK bit error bound. The step log is
  // checked from entry first_entry on, or from the next entry when it is negative.
  task automatic acq_lock_and_track(input real snr_db, input int frames, input longint start_symbols,
                                    output bit locked, input int first_entry = -1);
    logic [31:0] data;
    real bound;
    real ber[2];
    int from;
    from = first_entry >= 0 ? first_entry : acq_log.size();
    acq_lock_seen = 1'b0;
    acq_wait_step(ACQ_DD, cycle + 2 * ACQ_LOCK_SYMBOLS / LANES, locked);
    check(locked, "the sequencer reaches DD");
    if (!locked) return;
    check(acq_lock_seen && acq_lock_symbols - start_symbols <= ACQ_LOCK_SYMBOLS, $sformatf(
          "frame lock %0d symbols after signal, within 2^20", acq_lock_symbols - start_symbols));
    apb_idle(4 * FRAME_LEN / LANES);
    apb_read(REG_IRQ_STATUS, data);
    check(data[IRQ_ACQ_DONE], $sformatf("ACQ_DONE once DD's commit finished: IRQ_STATUS 0x%08x",
                                        data));
    check(data[IRQ_ACQ_DONE] == fd_top_dpi_irq_status() [IRQ_ACQ_DONE], "model ACQ_DONE");
    acq_check_log(from);

    fd_fec_check_init(LANES);
    e2e_monitor = 1'b1;
    apb_idle((frames + 1) * FRAME_LEN / LANES);
    e2e_monitor = 1'b0;
    fd_fec_check_report();
    // A decoded quadrant bit is wrong only when the symbol or its reference is, so the
    // differential code at most doubles the bit error ratio
    bound = fd_channel_theory_ber(0, snr_db - 1.0) * (acq_blind ? 2.0 : 1.0);
    ber[0] = fd_fec_check_ber(0);
    ber[1] = fd_fec_check_ber(1);
    check(fd_fec_check_count(FEC_SYNCS) == 1, "FEC checker found the transmitted frames once");
    check(fd_fec_check_count(FEC_ACCOUNTING_ERRORS) == 0,
          "symbol accounting: payload, pilots and header add up to the symbols sent");
    check(fd_fec_check_errors() == 0, "FEC word format");
    check(fd_fec_check_count(FEC_FRAMES_CLEAN) >= longint'(frames - 1), $sformatf(
          "%0d clean frames checked", fd_fec_check_count(FEC_FRAMES_CLEAN)));
    check(ber[0] <= bound, $sformatf("BER X %.3e within bound %.3e", ber[0], bound));
    check(ber[1] <= bound, $sformatf("BER Y %.3e within bound %.3e", ber[1], bound));
    apb_read(REG_STATUS, data);
    check(data[ST_ACQ_FRAME_LOCK] && data[11:8] == 4'(ACQ_DD), $sformatf(
          "frame lock held in DD: STATUS 0x%08x", data));
    if (acq_blind) acq_check_blind();
  endtask

  task automatic acq_start(input real beta, input real frequency, input real theta,
                           input real dgd, input real ppm);
    logic [31:0] data;
    apb_read(REG_ACQ_STATUS, data);
    check(data == 32'h1, $sformatf("the sequencer waits in DETECT after rst_n: 0x%08x", data));
    apb_read(REG_STATUS, data);
    check(data[11:8] == 4'(ACQ_DETECT), $sformatf("STATUS shows DETECT: 0x%08x", data));
    acq_channel(12.0, beta, frequency, theta, dgd, ppm);
    // The sequencer's first commit takes the blind bit with every other shadow
    if (acq_blind) begin
      data = {16'h0, 8'(E2E_SPACING), 8'h0};
      data[ACQ_BLIND_BIT] = 1'b1;
      apb_write(REG_ACQ_FRAME_FORMAT, data);
    end
    // Tap centering on from the first commit, as if CENTROID_ENABLE reset set
    if ($test$plusargs("acq_centroid")) begin
      apb_write(REG_E2E_TR_CONTROL, 32'h5);
      centre_steps = '{0, 0};
      centre_count_on = 1'b1;
    end
    apb_write(REG_IRQ_ENABLE, 32'(1 << IRQ_ACQ_DONE) | 32'(1 << IRQ_ACQ_TIMEOUT));
    e2e_start();
  endtask

  real acq_beta;
  real acq_frequency;
  real acq_theta;
  real acq_dgd;
  real acq_ppm;

  // Channel of a run from plusargs, with the CI case as default
  function automatic void acq_arguments();
    if (!$value$plusargs("acq_beta=%f", acq_beta)) acq_beta = 4000000.0;
    if (!$value$plusargs("acq_freq=%f", acq_frequency)) acq_frequency = 0.02;
    if (!$value$plusargs("acq_theta=%f", acq_theta)) acq_theta = 0.4;
    if (!$value$plusargs("acq_dgd=%f", acq_dgd)) acq_dgd = 0.0;
    if (!$value$plusargs("acq_ppm=%f", acq_ppm)) acq_ppm = 20.0;
    acq_blind = $test$plusargs("acq_blind");
  endfunction

  // First search result of a run, against the channel's offset and the pull-in range of the
  // pilot tracking loop at the largest pilot spacing and average
  localparam longint ACQ_PULL_IN = 64'd1 << 22;
  bit acq_first_search_seen;
  logic [31:0] acq_first_search;

  always @(negedge clk) begin
    if (acq_model_on && rst_n === 1'b1 && dut.foe_fs_valid === 1'b1 &&
        dut.foe_ctrl_status.search_done === 1'b1 && !acq_first_search_seen) begin
      acq_first_search_seen = 1'b1;
      acq_first_search = dut.foe_fs_nco.freq;
    end
  end

  task automatic acq_check_first_search();
    longint offset;
    longint error;
    offset = longint'(acq_frequency * 4294967296.0);
    error = longint'(signed'(acq_first_search)) - offset;
    check(acq_first_search_seen, "a frequency search lands");
    $display("acq: first search result %0d against the offset %0d", signed'(acq_first_search),
             offset);
    check(error < ACQ_PULL_IN && -error < ACQ_PULL_IN, $sformatf(
          "first search result %0d within 2^22 of the offset %0d", signed'(acq_first_search),
          offset));
  endtask

  // Frequency word through a monitor snapshot, checked against the model. The word moves on
  // every block in blind mode, and a plain read of FOE_FREQ samples it at a cycle that the
  // model does not mark, while the snapshot takes it from a known block.
  task automatic acq_snapshot_word(output logic [31:0] data);
    apb_write(REG_ACQ_PM_CONTROL, 32'h1);
    pm_read(REG_ACQ_PM_FOE_FREQ, data);
  endtask

  // Blind mode after lock: no slip flag, and the word on the channel's offset. A tracking
  // integrator that took the offset in before the search had landed would leave the word near
  // twice the offset (design review case DR-14).
  task automatic acq_check_blind();
    logic [31:0] data;
    longint offset;
    longint expected;
    apb_read(REG_ACQ_SLIP_COUNT, data);
    check(data == 32'h0, $sformatf("no slip flagged in blind mode, CPR_SLIP_COUNT 0x%08x", data));
    acq_snapshot_word(data);
    expected = longint'(acq_frequency * 4294967296.0);
    offset = longint'($signed(data)) - expected;
    $display("acq: blind word 0x%08x, %0d from the channel's offset", data, offset);
    check(offset >= -ACQ_FINE_STEP && offset <= ACQ_FINE_STEP, $sformatf(
          "FOE_FREQ 0x%08x within one fine step of the offset word 0x%08x", data, 32'(expected)));
  endtask

  task automatic acq_test();
    bit locked;
    acq_arguments();
    watchdog_limit = cycle + 4 * ACQ_LOCK_SYMBOLS / LANES;
    acq_start(acq_beta, acq_frequency, acq_theta, acq_dgd, acq_ppm);
    acq_lock_and_track(12.0, 3, 0, locked);
    acq_check_first_search();
    acq_check_restarts(0, 0);
    if (centre_count_on) begin
      $display("acq: centering steps +1 %0d, -1 %0d", centre_steps[0], centre_steps[1]);
    end
    e2e_active = 1'b0;
  endtask

  // Lock, a stretch of zeros that raises LOS, a restart from DETECT and a second lock
  task automatic acq_los_test();
    logic [31:0] data;
    bit locked;
    bit reached;
    acq_arguments();
    watchdog_limit = cycle + 8 * ACQ_LOCK_SYMBOLS / LANES;
    acq_start(acq_beta, acq_frequency, acq_theta, acq_dgd, acq_ppm);
    acq_lock_and_track(12.0, 1, 0, locked);
    if (!locked) return;
    apb_write(REG_IRQ_STATUS, 32'h1FFF);

    // Zero blocks in place of the channel
    e2e_active = 1'b0;
    adc_stimulus = STIM_WEAK;
    adc_idle_ppm = 200;
    adc_burst_max = 1;
    adc_run = 1'b1;
    acq_wait_step(ACQ_DETECT, cycle + 4000, reached);
    check(reached, "loss of signal sends the sequencer to DETECT");
    acq_check_restarts(0, 1);
    apb_read(REG_IRQ_STATUS, data);
    check(data[IRQ_LOS_SET] && !data[IRQ_ACQ_TIMEOUT], $sformatf(
          "LOS_SET without ACQ_TIMEOUT: IRQ_STATUS 0x%08x", data));
    apb_idle(400);
    acq_read_status(data);
    check(data[3:0] == 4'(ACQ_DETECT), $sformatf("DETECT held without signal: 0x%08x", data));

    // The channel again
    adc_run = 1'b0;
    e2e_active = 1'b1;
    acq_lock_and_track(12.0, 1, fd_channel_tx_symbols(), locked);
    check(locked, "re-lock after loss of signal");
    acq_check_restarts(0, 1);
    e2e_active = 1'b0;
  endtask

  // A scan limit too short for the scan: timeouts at SCAN, restarts and the interrupt
  task automatic acq_timeout_test();
    logic [31:0] data;
    bit reached;
    int timeouts;
    acq_arguments();
    watchdog_limit = cycle + 200000;
    apb_write(REG_ACQ_LIMIT_SCAN, 32'd24);
    acq_start(acq_beta, acq_frequency, acq_theta, acq_dgd, acq_ppm);
    reached = 1'b0;
    for (int i = 0; i < 2000 && !reached; i++) begin
      apb_idle(16);
      reached = irq === 1'b1;
    end
    check(reached, "irq with ACQ_TIMEOUT enabled");
    apb_read(REG_IRQ_STATUS, data);
    check(data[IRQ_ACQ_TIMEOUT] && !data[IRQ_ACQ_DONE], $sformatf(
          "ACQ_TIMEOUT set: IRQ_STATUS 0x%08x", data));
    apb_idle(4000);
    apb_read(REG_ACQ_RESTARTS, data);
    timeouts = int'(data[15:0]);
    check(timeouts >= 2, $sformatf("SCAN keeps timing out: %0d timeouts", timeouts));
    acq_check_restarts(int'(fd_top_dpi_acq_restarts() & 'hFFFF), 0);
    acq_read_status(data);
    check(data[3:0] == 4'(ACQ_SCAN) || data[3:0] == 4'(ACQ_DETECT), $sformatf(
          "the sequencer stays between DETECT and SCAN: 0x%08x", data));
    foreach (acq_log[i]) begin
      check(acq_log[i].step <= ACQ_SCAN, $sformatf("no step past SCAN, %s entered",
                                                   acq_step_name[acq_log[i].step]));
      if (i > 0 && acq_log[i].step == ACQ_DETECT && acq_log[i-1].step == ACQ_SCAN)
        check(acq_log[i].entry_cycle > acq_log[i-1].entry_cycle + 24, "timeout after 24 blocks");
    end

    // With the default limit the next pass gets through SCAN
    apb_write(REG_ACQ_LIMIT_SCAN, 32'h1000);
    acq_wait_step(ACQ_SCAN + 1, cycle + 20000, reached);
    check(reached, "SCAN finishes with the default limit");
    e2e_active = 1'b0;
  endtask

  // Noise alone: the sequencer cycles through its timeouts, never frame lock, never an FEC word
  task automatic acq_noise_test();
    logic [31:0] data;
    longint symbols;
    longint blocks;
    if (!$value$plusargs("acq_symbols=%d", symbols)) symbols = ACQ_LOCK_SYMBOLS;
    blocks = symbols / LANES;
    watchdog_limit = cycle + 2 * blocks + 100000;
    apb_read(REG_ACQ_STATUS, data);
    check(data == 32'h1, $sformatf("the sequencer waits in DETECT after rst_n: 0x%08x", data));
    adc_stimulus = STIM_RANDOM;
    adc_amplitude = 32;
    adc_idle_ppm = 400;
    adc_burst_max = 1;
    model_on = 1'b1;
    start_traffic();
    while (adc_blocks_driven < blocks) apb_idle(256);
    adc_run = 1'b0;
    apb_idle(400);
    $display("acq: noise, %0d blocks of %0d symbols, %0d steps entered", adc_blocks_driven, LANES,
             acq_log.size());
    check(!acq_lock_seen, "no frame lock on noise");
    check(fec_words == 0, $sformatf("no FEC word on noise: %0d", fec_words));
    apb_read(REG_IRQ_STATUS, data);
    check(!data[IRQ_ACQ_FRAME_LOCK] && !data[IRQ_ACQ_DONE], $sformatf(
          "neither FRAME_LOCK nor ACQ_DONE: IRQ_STATUS 0x%08x", data));
    acq_check_restarts(int'(fd_top_dpi_acq_restarts() & 'hFFFF), 0);
    foreach (acq_log[i])
      check(acq_log[i].step <= ACQ_FRAME, $sformatf("no step past FRAME, %s entered",
                                                    acq_step_name[acq_log[i].step]));
  endtask

  // Frequency word at the edge of the offset range: the base at 4 GHz of either sign, the pilot
  // error forced to its largest value until the word rails, then to the other extreme until it
  // leaves the rail again. The word saturates and never changes sign, and every block matches the
  // model, which gets the same forced errors.
  bit edge_rail_seen;
  bit edge_left_seen;
  logic [31:0] edge_rail;

  always @(negedge clk) begin
    if (rst_n === 1'b1 && dut.foe_fs_valid === 1'b1 && edge_watch != 0) begin
      if (dut.foe_fs_nco.freq == edge_rail) edge_rail_seen = 1'b1;
      else if (edge_rail_seen) edge_left_seen = 1'b1;
    end
  end

  task automatic nco_edge_inject(input int error, input int blocks);
    logic [SEQ_W-1:0] last_seq;
    freq_fb_t feedback;
    last_seq = search_input_seq;
    for (int injected = 0; injected < blocks;) begin
      @(negedge clk);
      #2ps;
      force dut.cpr_foe_freq = '0;
      if (search_input_seq != last_seq) begin
        last_seq = search_input_seq;
        fd_top_dpi_freq_inject(int'(last_seq), error);
        feedback.valid = 1'b1;
        feedback.seq = last_seq;
        feedback.error = 24'(error);
        force dut.cpr_foe_freq = feedback;
        injected++;
      end
    end
    @(negedge clk);
    #2ps;
    force dut.cpr_foe_freq = '0;
  endtask

  task automatic nco_edge_run(input int direction);
    logic [31:0] data;
    int push;
    int pull;
    push = direction > 0 ? 32'sh007F_FFFF : -32'sh0080_0000;
    pull = direction > 0 ? -32'sh0080_0000 : 32'sh007F_FFFF;
    edge_rail = direction > 0 ? 32'h7FFF_FFFF : 32'h8000_0000;

    // Integrator cleared with tracking off, then the base at 4 GHz and tracking at ki_shift 0
    apb_write(REG_SEARCH_FOE_CONTROL, 32'h0000_0000);
    search_commit();
    apb_write(REG_SEARCH_FOE_FREQ_BASE, direction > 0 ? ACQ_FREQ_WORD_4GHZ : -ACQ_FREQ_WORD_4GHZ);
    apb_write(REG_SEARCH_FOE_CONTROL, 32'h0000_0001);
    search_commit();
    edge_wrong_sign = 0;
    edge_rail_seen = 1'b0;
    edge_left_seen = 1'b0;
    edge_watch = direction;

    // About 210 blocks take the word to the rail and 257 the integrator, 300 hold it there
    nco_edge_inject(push, 300);
    apb_idle(2 * DELAY_FREQ + 64);
    check(edge_rail_seen, $sformatf("word reaches the rail 0x%08x", edge_rail));
    apb_read(REG_SEARCH_FOE_FREQ, data);
    check(data == edge_rail, $sformatf("FOE_FREQ 0x%08x held at the rail", data));

    // The wound-up integrator leaves the rail after about 48 blocks of the other extreme
    nco_edge_inject(pull, 100);
    apb_idle(2 * DELAY_FREQ + 64);
    check(edge_left_seen, "word leaves the rail once the integrator has unwound");
    apb_read(REG_SEARCH_FOE_FREQ, data);
    check(data == 32'(fd_top_dpi_foe_freq()) && data != edge_rail && data[31] == (direction < 0),
          $sformatf("FOE_FREQ 0x%08x off the rail with the base's sign, model 0x%08x", data,
                    fd_top_dpi_foe_freq()));
    check(edge_wrong_sign == 0, $sformatf("the word never changes sign, %0d blocks of the other sign",
                                          edge_wrong_sign));
    edge_watch = 0;
  endtask

  task automatic nco_edge_test();
    model_on = 1'b1;
    fd_channel_defaults();
    fd_channel_set_snr_db(30.0);
    check(fd_channel_init(LANES, seed) == 0, "channel generator accepts the build size");
    adc_stimulus = STIM_CHANNEL;
    watchdog_limit = cycle + 40 * FRAME_LEN / LANES;
    start_traffic();
    apb_idle(FRAME_LEN / LANES);
    @(negedge clk);
    #2ps;
    force dut.cpr_foe_freq = '0;
    fd_top_dpi_freq_hold(1);
    nco_edge_run(1);
    nco_edge_run(-1);
    adc_run = 1'b0;
    apb_idle(400);
  endtask

  // Repacker inserts in traffic with the frame locked: at +100 ppm the transmitter clock runs fast,
  // so surplus samples build up and leave as an extra block on an idle input cycle. Each run
  // needs at least one insert whose block holds a pilot, and every boundary matches the model.
  task automatic repacker_pilot_test();
    bit locked;
    longint frames;
    real ppm;
    if (!$value$plusargs("acq_ppm=%f", ppm)) ppm = 100.0;
    if (!$value$plusargs("frames=%d", frames)) frames = 64;
    e2e_channel(0, 12.0, 4000000.0, 0.002, ppm);
    watchdog_limit = cycle + (frames + 24) * FRAME_LEN / LANES * 2;
    e2e_start();
    e2e_acquire(0, 4000000, 0.002, locked);
    if (!locked) return;
    apb_idle(int'(frames * FRAME_LEN / LANES));
    $display("repacker: %0d inserts at %.0f ppm, %0d with a pilot in the block", fd_top_dpi_inserts(),
             ppm, fd_top_dpi_inserts_pilot());
    check(fd_top_dpi_inserts() > 0, "the repacker inserts at least one block");
    check(fd_top_dpi_inserts_pilot() > 0, "an inserted block holds a pilot with the frame locked");
    e2e_active = 1'b0;
  endtask

  task automatic acq_run(input string name, output bit known);
    known = 1'b1;
    case (name)
      "acq": acq_test();
      "acq_los": acq_los_test();
      "acq_timeout": acq_timeout_test();
      "acq_noise": acq_noise_test();
      "nco_edge": nco_edge_test();
      "repacker_pilot": repacker_pilot_test();
      default: known = 1'b0;
    endcase
  endtask
