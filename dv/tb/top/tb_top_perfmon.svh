// Performance monitor and capture buffer tests, included in tb_top after the scan tests

  import "DPI-C" function int fd_pm_dpi_present(input longint cycle);
  import "DPI-C" function int fd_pm_dpi_estimator(input longint cycle);
  import "DPI-C" function void fd_pm_dpi_edge(input longint cycle, input int los);
  import "DPI-C" function int fd_pm_dpi_data_read(output int error, output int wait_states);
  import "DPI-C" function int fd_pm_dpi_slips();
  import "DPI-C" function int fd_pm_dpi_capture_state();
  import "DPI-C" function int fd_pm_dpi_capture_count();
  import "DPI-C" function longint fd_pm_dpi_live(input int pol, input int which);
  import "DPI-C" function void fd_pm_dpi_force_slips(input int slips);
  import "DPI-C" function int fd_cpr_lookahead_blocks();
  localparam logic [11:0] REG_PM_CONTROL = 12'h400;
  localparam logic [11:0] REG_PM_SLIP_COUNT = 12'h404;
  localparam logic [11:0] REG_PM_FOE_FREQ = 12'h408;
  localparam logic [11:0] REG_PM_CDC_BETA = 12'h410;
  localparam logic [11:0] REG_PM_CDC_SCAN_BETA = 12'h414;
  localparam logic [11:0] REG_PM_PILOTS_X = 12'h420;
  localparam logic [11:0] REG_PM_DECISION_ERRORS_X = 12'h424;
  localparam logic [11:0] REG_PM_PILOTS_Y = 12'h440;
  localparam logic [11:0] REG_PM_DECISION_ERRORS_Y = 12'h444;
  localparam logic [11:0] REG_PM_FRAME_FORMAT = 12'h244;
  localparam int PM_POL_STRIDE = 'h20;
  localparam int PM_SNR_PILOTS = 2048;
  localparam real PM_SNR_MARGIN_DB = 1.0;
  localparam real PM_SNR_SIGMAS = 5.0;
  localparam logic [11:0] REG_CAPTURE_CONTROL = 12'h480;
  localparam logic [11:0] REG_CAPTURE_STATUS = 12'h484;
  localparam logic [11:0] REG_CAPTURE_FIRST = 12'h488;
  localparam logic [11:0] REG_CAPTURE_INDEX = 12'h48C;
  localparam logic [11:0] REG_CAPTURE_DATA = 12'h490;
  localparam logic [31:0] PM_SNAPSHOT = 32'h1;
  localparam logic [31:0] PM_CLEAR = 32'h2;
  localparam logic [31:0] CAPTURE_START = 32'h10;
  localparam logic [31:0] CAPTURE_ABORT = 32'h20;
  localparam int CAPTURE_BUSY = 0;
  localparam int CAPTURE_RUNNING = 1;
  localparam int CAPTURE_DONE = 2;
  localparam int CAPTURE_ABORTED = 3;
  localparam int CAPTURE_MARKED = 4;
  localparam int CAPTURE_ENTRIES = 4096;
  localparam int CAPTURE_LANES = LANES < 16 ? LANES : 16;
  localparam int ST_FRAME_LOCK = 3;

  // Snapshot registers, each compared with the model after every snapshot
  localparam logic [11:0] PM_SNAPSHOT_OFFSETS[17] = '{
      12'h404,
      12'h408,
      12'h40C,
      12'h410,
      12'h414,
      12'h420,
      12'h424,
      12'h428,
      12'h42C,
      12'h430,
      12'h434,
      12'h440,
      12'h444,
      12'h448,
      12'h44C,
      12'h450,
      12'h454
  };

  // The monitor model follows the tap: every block on the carrier recovery output and every
  // estimator output takes its record from the chain in the cycle the slice presents it, and
  // the register side steps once per cycle after the writes and the loss-of-signal reference
  // of that cycle are known.
  bit pm_check_slips;
  bit pm_force_slips;
  longint pm_blocks;
  longint pm_slip_blocks;

  always @(negedge clk) begin
    if (model_on && rst_n === 1'b1) begin
      if (dut.cpr_dm_valid === 1'b1) begin
        logic [1:0] slips;
        if (fd_pm_dpi_present(cycle) != 0) begin
          check(1'b0, "carrier recovery output block that the monitor model did not expect");
        end else begin
          pm_blocks++;
          slips = 2'(fd_pm_dpi_slips());
          if (slips != 0) pm_slip_blocks++;
          if (pm_check_slips && !pm_force_slips)
            check({dut.cpr_ctrl_status.slip_x, dut.cpr_ctrl_status.slip_y} === slips, $sformatf(
                  "slip bits %b%b, the model gives %b", dut.cpr_ctrl_status.slip_x,
                  dut.cpr_ctrl_status.slip_y, slips));
        end
      end
      if (dut.foe_fs_valid === 1'b1 && fd_pm_dpi_estimator(cycle) != 0)
        check(1'b0, "estimator output block that the monitor model did not expect");
    end
  end

  always @(negedge clk) begin
    #2ps;
    if (rst_n === 1'b1)
      fd_pm_dpi_edge(cycle - 1, los_history.exists(cycle - 1) ? int'(los_history[cycle-1]) : 1);
  end

  // Read checked against the monitor model as it was in the setup phase
  task automatic pm_read(input logic [11:0] address, output logic [31:0] data);
    bit error;
    int wait_states;
    int expected;
    int expected_error;
    apb_access(1'b0, address, 32'h0, 4'h0, data, error, wait_states);
    expected = fd_top_dpi_read(int'(address), expected_error);
    check(error == expected_error[0] && wait_states == 0 && data == expected, $sformatf(
          "read 0x%03x: 0x%08x pslverr %0b, %0d wait states, the model gives 0x%08x pslverr %0b",
          address, data, error, wait_states, expected, expected_error[0]));
    apb_gap();
  endtask

  // Read of CAPTURE_DATA with its wait states, the model advancing its index alike
  task automatic pm_data_read(output logic [31:0] data, output bit error);
    int wait_states;
    int expected;
    int expected_error;
    int expected_wait;
    apb_access(1'b0, REG_CAPTURE_DATA, 32'h0, 4'h0, data, error, wait_states);
    expected = fd_pm_dpi_data_read(expected_error, expected_wait);
    check(error == expected_error[0] && wait_states == expected_wait && data == expected, $sformatf(
          "CAPTURE_DATA: 0x%08x pslverr %0b, %0d wait states, the model gives 0x%08x pslverr %0b, %0d",
          data, error, wait_states, expected, expected_error[0], expected_wait));
    apb_gap();
  endtask

  task automatic pm_snapshot(input logic [31:0] bits);
    logic [31:0] data;
    logic [31:0] pilots[2];
    logic [31:0] errors[2];
    apb_write(REG_PM_CONTROL, bits);
    foreach (PM_SNAPSHOT_OFFSETS[i]) pm_read(PM_SNAPSHOT_OFFSETS[i], data);
    // Checks that do not need the model: both polarizations share the pilot positions
    pm_read(REG_PM_PILOTS_X, pilots[0]);
    pm_read(REG_PM_PILOTS_Y, pilots[1]);
    pm_read(REG_PM_DECISION_ERRORS_X, errors[0]);
    pm_read(REG_PM_DECISION_ERRORS_Y, errors[1]);
    check(pilots[0] == pilots[1] && errors[0] <= pilots[0] && errors[1] <= pilots[1], $sformatf(
          "snapshot pilots X %0d Y %0d, decision errors X %0d Y %0d", pilots[0], pilots[1],
          errors[0], errors[1]));
  endtask

  // Noisy QPSK through the seeded channel, frame lock with the reset settings
  task automatic pm_lock(input real snr_db);
    bit reached;
    fd_channel_defaults();
    fd_channel_set_snr_db(snr_db);
    check(fd_channel_init(LANES, seed) == 0, "channel generator accepts the build size");
    model_on = 1'b1;
    pm_check_slips = 1'b1;
    adc_stimulus = STIM_CHANNEL;
    start_traffic();
    wait_status_bit(ST_FRAME_LOCK, 1'b1, 2000, reached);
    check(reached, $sformatf("frame lock at %.1f dB", snr_db));
    // Carrier recovery's look-ahead, so that locked blocks reach the monitor
    apb_idle(fd_cpr_lookahead_blocks() + 200);
  endtask


  // A quarter turn of both polarizations between two pilots of the next frame
  task automatic pm_phase_step(input real turns);
    int index;
    index = 64 + 32 * int'($urandom_range(400, 20)) + int'($urandom_range(30, 2));
    fd_channel_set_phase_step(index, turns);
  endtask

  // Counters, snapshot and clear while counts move, slips and the readbacks
  task automatic pm_counters();
    logic [31:0] data;
    logic [31:0] held;
    longint slip_blocks;
    watchdog_limit = cycle + 40 * FRAME_LEN / LANES;
    pm_lock(7.0);

    // Snapshots in traffic, with clears alone and with a snapshot
    for (int round = 0; round < 8; round++) begin
      apb_idle(int'($urandom_range(300, 20)));
      case (round % 4)
        1: apb_write(REG_PM_CONTROL, PM_CLEAR);
        2: pm_snapshot(PM_SNAPSHOT | PM_CLEAR);
        default: ;
      endcase
      pm_snapshot(PM_SNAPSHOT);
    end
    apb_read(REG_PM_PILOTS_X, held);
    check(held != 0, "pilots counted after lock");

    // The snapshot holds while the live values move
    apb_idle(200);
    pm_read(REG_PM_PILOTS_X, data);
    check(data == held, $sformatf("PM_PILOTS_X holds between snapshots: 0x%08x, then 0x%08x",
                                  held, data));

    // Back-to-back snapshots, every block in exactly one interval
    apb_idle_percent = 0;
    for (int i = 0; i < 6; i++) pm_snapshot(i % 2 == 0 ? PM_SNAPSHOT : PM_SNAPSHOT | PM_CLEAR);
    apb_idle_percent = 30;

    // Quarter-turn steps give one slip per polarization each
    slip_blocks = pm_slip_blocks;
    pm_snapshot(PM_SNAPSHOT | PM_CLEAR);
    pm_phase_step(0.25);
    apb_idle(2 * FRAME_LEN / LANES);
    pm_phase_step(-0.25);
    apb_idle(2 * FRAME_LEN / LANES);
    pm_snapshot(PM_SNAPSHOT);
    pm_read(REG_PM_SLIP_COUNT, data);
    $display("perfmon: %0d slip blocks, PM_SLIP_COUNT 0x%08x", pm_slip_blocks - slip_blocks, data);
    check(data[15:0] >= 2 && data[31:16] >= 2, $sformatf(
          "two quarter-turn steps counted on both polarizations: 0x%08x", data));

    // Dispersion readback: a software commit of CDC_BETA
    apb_write(REG_CDC_BETA, 32'h0000_4000);
    begin
      longint go_cycle;
      bit reached;
      commit_when_idle(go_cycle);
      wait_status_bit(ST_BUSY, 1'b0, 4000, reached);
      check(reached, "commit of CDC_BETA finishes");
      fd_top_dpi_commit_done();
    end
    pm_snapshot(PM_SNAPSHOT);
    pm_read(REG_PM_CDC_BETA, data);
    check(data == 32'h0000_4000, $sformatf("PM_CDC_BETA 0x%08x after the commit", data));

    // Scan result: a one-block scan whose result control applies with a commit of its own
    apb_write(REG_IRQ_ENABLE, 32'(1 << IRQ_CDC_SCAN_DONE));
    scan_watch = 1'b1;
    scan_held_beta = 32'h0;
    scan_one("perfmon", 2 * SCAN_COARSE_RESET, 0.4, 0.0, 0, SCAN_MIN_RESET, SCAN_MAX_RESET,
             SCAN_COARSE_RESET, SCAN_FINE_RESET, 1'b0, 1'b0);
    apb_idle(64);
    pm_snapshot(PM_SNAPSHOT);
    pm_read(REG_PM_CDC_SCAN_BETA, data);
    check(data == 32'(fd_top_dpi_scan_beta()) && data != 0, $sformatf(
          "PM_CDC_SCAN_BETA 0x%08x holds the scan result", data));
    pm_read(REG_PM_CDC_BETA, data);
    check(data == 32'(fd_top_dpi_scan_beta()), $sformatf("PM_CDC_BETA 0x%08x holds the applied result",
                                                          data));
    adc_run = 1'b0;
    apb_idle(400);
  endtask

  // Slip count saturation: every block carries both slip bits, driven at the monitor's input
  task automatic pm_saturation();
    logic [31:0] data;
    longint blocks;
    watchdog_limit = cycle + 80000 * 2;
    pm_lock(20.0);
    pm_snapshot(PM_SNAPSHOT | PM_CLEAR);
    pm_force_slips = 1'b1;
    fd_pm_dpi_force_slips(3);
    force dut.cpr_ctrl_status = '1;
    blocks = pm_blocks;
    while (pm_blocks < blocks + 65535 + 200) apb_idle(256);
    pm_snapshot(PM_SNAPSHOT);
    pm_read(REG_PM_SLIP_COUNT, data);
    check(data == 32'hFFFF_FFFF, $sformatf("PM_SLIP_COUNT saturates: 0x%08x", data));
    apb_write(REG_PM_CONTROL, PM_CLEAR);
    apb_idle(100);
    pm_snapshot(PM_SNAPSHOT);
    release dut.cpr_ctrl_status;
    fd_pm_dpi_force_slips(0);
    pm_force_slips = 1'b0;
    adc_run = 1'b0;
    apb_idle(400);
  endtask

  // Capture status polled until the capture is idle, every read against the model, with a
  // read of CAPTURE_DATA while busy
  task automatic pm_capture_wait(input string what);
    logic [31:0] status;
    logic [31:0] data;
    logic [31:0] index_before;
    logic [31:0] index_after;
    bit error;
    bit busy_read;
    int guard;
    busy_read = 1'b0;
    guard = 0;
    do begin
      pm_read(REG_CAPTURE_STATUS, status);
      if (status[CAPTURE_BUSY] && !busy_read) begin
        pm_read(REG_CAPTURE_INDEX, index_before);
        pm_data_read(data, error);
        pm_read(REG_CAPTURE_INDEX, index_after);
        check(error && data == 0 && index_after == index_before, $sformatf(
              "%s: CAPTURE_DATA while busy gives pslverr %0b data 0x%08x, index %0d then %0d",
              what, error, data, index_before, index_after));
        busy_read = 1'b1;
      end
      apb_idle(int'($urandom_range(40, 1)));
      guard++;
    end while (status[CAPTURE_BUSY] && guard < 4000);
    check(!status[CAPTURE_BUSY], $sformatf("%s: capture finishes, CAPTURE_STATUS 0x%08x", what,
                                           status));
  endtask

  // Entries first to first + entries − 1 of both polarizations
  task automatic pm_read_buffer(input string what, input int first, input int entries);
    logic [31:0] data;
    bit error;
    int failures;
    failures = failed;
    apb_idle_percent = 0;
    apb_write(REG_CAPTURE_INDEX, 32'(2 * first));
    for (int i = 0; i < 2 * entries; i++) pm_data_read(data, error);
    apb_idle_percent = 30;
    $display("perfmon: %s: entries %0d to %0d of each polarization read, %0d differ", what, first,
             first + entries - 1, failed - failures);
  endtask

  // An aborted capture: the first entries, the last ones written and the first ones beyond
  task automatic pm_read_aborted(input string what, input int count);
    pm_read_buffer(what, 0, count < 32 ? count : 32);
    if (count > 32) pm_read_buffer(what, count - 32, 32 + CAPTURE_LANES);
    else pm_read_buffer(what, count, CAPTURE_LANES);
  endtask

  // +capture_entries sets how many entries of each polarization a whole capture reads back
  task automatic pm_capture_one(input string what, input int trigger_code, input bit step);
    logic [31:0] status;
    logic [31:0] first;
    int entries;
    if (!$value$plusargs("capture_entries=%d", entries)) entries = 256;
    apb_write(REG_CAPTURE_CONTROL, CAPTURE_START | 32'(trigger_code));
    if (step) pm_phase_step(0.25);
    pm_capture_wait(what);
    pm_read(REG_CAPTURE_STATUS, status);
    pm_read(REG_CAPTURE_FIRST, first);
    $display("perfmon: %s capture, CAPTURE_STATUS 0x%08x, CAPTURE_FIRST 0x%08x", what, status,
             first);
    check(status[CAPTURE_DONE] && status[28:16] == 13'(CAPTURE_ENTRIES), $sformatf(
          "%s: capture done with 4,096 entries: 0x%08x", what, status));
    if (trigger_code == 1)
      check(first[16] && (FRAME_LEN - int'(first[13:0])) % FRAME_LEN < LANES, $sformatf(
            "%s: first block holds frame index 0: 0x%08x", what, first));
    pm_read_buffer(what, 0, entries);
  endtask

  // Each trigger, a read while busy, a start while busy, a commit during a capture and aborts
  task automatic pm_capture();
    logic [31:0] data;
    bit error;
    watchdog_limit = cycle + 400 * FRAME_LEN / LANES;

    // After rst_n the buffer reads 0, with the wait states of a RAM read
    apb_idle(20);
    pm_data_read(data, error);
    pm_read(REG_CAPTURE_INDEX, data);
    pm_lock(12.0);

    pm_capture_one("immediate", 0, 1'b0);
    pm_capture_one("frame start", 1, 1'b0);
    pm_capture_one("slip", 2, 1'b1);

    // A start while a capture runs is ignored, and a commit during the capture marks it. The
    // marked block needs about 340 cycles from the front end to the monitor, and the capture
    // about 260, so the capture starts 150 cycles after the marker leaves the front end.
    begin
      longint go_cycle;
      longint markers;
      markers = markers_at_fe;
      apb_write(REG_FRAME_DEMAP, 32'h0000_0045);
      commit_when_idle(go_cycle);
      while (markers_at_fe == markers) @(negedge clk);
    end
    apb_idle(150);
    apb_write(REG_CAPTURE_CONTROL, CAPTURE_START);
    apb_idle(30);
    apb_write(REG_CAPTURE_CONTROL, CAPTURE_START | 32'h1);
    pm_capture_wait("commit");
    pm_read(REG_CAPTURE_STATUS, data);
    check(data[CAPTURE_DONE] && data[CAPTURE_MARKED], $sformatf(
          "commit during a capture: done and marked, 0x%08x", data));
    begin
      bit reached;
      wait_status_bit(ST_BUSY, 1'b0, 4000, reached);
      fd_top_dpi_commit_done();
    end

    // Abort by register: the entries so far stay readable
    apb_write(REG_CAPTURE_CONTROL, CAPTURE_START);
    apb_idle(int'($urandom_range(120, 40)));
    apb_write(REG_CAPTURE_CONTROL, CAPTURE_ABORT);
    pm_read(REG_CAPTURE_STATUS, data);
    check(data[CAPTURE_ABORTED] && !data[CAPTURE_DONE] && !data[CAPTURE_BUSY] && data[28:16] != 0,
          $sformatf("abort by register: 0x%08x", data));
    pm_read_aborted("aborted", int'(data[28:16]));

    // START and ABORT in one write: a capture in progress is aborted and nothing starts
    apb_write(REG_CAPTURE_CONTROL, CAPTURE_START | 32'h2);
    apb_idle(20);
    apb_write(REG_CAPTURE_CONTROL, CAPTURE_START | CAPTURE_ABORT);
    pm_read(REG_CAPTURE_STATUS, data);
    check(!data[CAPTURE_BUSY] && data[CAPTURE_ABORTED], $sformatf(
          "START and ABORT while armed: 0x%08x", data));
    apb_write(REG_CAPTURE_CONTROL, CAPTURE_START | CAPTURE_ABORT);
    pm_read(REG_CAPTURE_STATUS, data);
    check(!data[CAPTURE_BUSY], $sformatf("START and ABORT while idle start nothing: 0x%08x", data));
    apb_write(REG_CAPTURE_CONTROL, CAPTURE_ABORT);
    pm_read(REG_CAPTURE_STATUS, data);
    adc_run = 1'b0;
    apb_idle(400);
  endtask

  // Soft reset, loss of signal and rst_n during a capture, and an access in the first cycle
  // after each reset ends
  task automatic pm_capture_resets();
    logic [31:0] data;
    logic [31:0] pilots;
    bit error;
    int wait_states;
    bit reached;
    watchdog_limit = cycle + 200 * FRAME_LEN / LANES;

    // First access after rst_n, its setup phase 0 to 3 cycles after the pin rises
    acq_hold_on_reset = 1'b0;
    for (int gap = 0; gap < 4; gap++) begin
      reset_slice(3);
      repeat (gap) @(negedge clk);
      apb_access(1'b0, gap % 2 == 0 ? REG_PM_PILOTS_X : REG_CAPTURE_STATUS, 32'h0, 4'h0, data,
                 error, wait_states);
      check(!error && data == 0 && wait_states <= 2, $sformatf(
            "monitor read %0d cycles after rst_n: 0x%08x pslverr %0b, %0d wait states", gap, data,
            error, wait_states));
    end
    acq_hold_on_reset = 1'b1;
    apb_idle(8);
    acq_hold();

    // Soft reset in mid-traffic during a capture
    pm_lock(12.0);
    pm_snapshot(PM_SNAPSHOT);
    apb_write(REG_CAPTURE_CONTROL, CAPTURE_START);
    apb_idle(int'($urandom_range(100, 30)));
    apb_idle_percent = 0;
    apb_write(REG_CONTROL, 32'h1);
    adc_accepting = 1'b0;
    adc_run = 1'b0;
    pm_read(REG_CAPTURE_STATUS, data);
    pm_read(REG_CAPTURE_STATUS, data);
    apb_idle_percent = 30;
    check(data[CAPTURE_ABORTED] && !data[CAPTURE_BUSY] && !data[CAPTURE_DONE], $sformatf(
          "soft reset aborts the capture: 0x%08x", data));
    apb_write(REG_CAPTURE_CONTROL, CAPTURE_START);
    pm_read(REG_CAPTURE_STATUS, data);
    check(!data[CAPTURE_BUSY], $sformatf("START ignored during the soft reset: 0x%08x", data));
    pm_read_aborted("soft reset", int'(data[28:16]));
    pm_snapshot(PM_SNAPSHOT);
    pm_read(REG_PM_PILOTS_X, pilots);
    check(pilots != 0, "live values kept through the soft reset");
    apb_idle(8);
    adc_queue.delete();
    adc_accept_cycle.delete();
    fd_top_dpi_datapath_reset();
    // Release, and monitor accesses in the very next cycles
    apb_idle_percent = 0;
    apb_write(REG_CONTROL, 32'h0);
    pm_read(REG_CAPTURE_STATUS, data);
    pm_read(REG_PM_PILOTS_X, data);
    apb_idle_percent = 30;

    // Traffic again, a whole capture
    start_traffic();
    wait_status_bit(ST_BUSY, 1'b0, 4000, reached);
    check(reached, "automatic commit after the soft reset finishes");
    wait_status_bit(ST_FRAME_LOCK, 1'b1, 2000, reached);
    check(reached, "frame lock after the soft reset");
    apb_idle(fd_cpr_lookahead_blocks() + 200);
    pm_capture_one("after the soft reset", 0, 1'b0);

    // Loss of signal during a capture: weak blocks set LOS after LOS_COUNT of them
    apb_write(REG_LOS_COUNT, 32'd4);
    apb_write(REG_CAPTURE_CONTROL, CAPTURE_START);
    apb_idle(20);
    adc_stimulus = STIM_WEAK;
    wait_status_bit(ST_LOS, 1'b1, 400, reached);
    check(reached, "LOS after weak blocks");
    pm_read(REG_CAPTURE_STATUS, data);
    check(data[CAPTURE_ABORTED] && !data[CAPTURE_BUSY], $sformatf(
          "loss of signal aborts the capture: 0x%08x", data));
    apb_write(REG_CAPTURE_CONTROL, CAPTURE_START);
    pm_read(REG_CAPTURE_STATUS, data);
    check(!data[CAPTURE_BUSY], $sformatf("START ignored while LOS is set: 0x%08x", data));
    pm_read_aborted("loss of signal", int'(data[28:16]));

    // rst_n during a capture: everything back to 0
    adc_stimulus = STIM_CHANNEL;
    apb_write(REG_LOS_COUNT, 32'h40);
    apb_idle(400);
    apb_write(REG_CAPTURE_CONTROL, CAPTURE_START);
    adc_run = 1'b0;
    apb_idle(400);
    reset_slice(3);
    apb_idle(8);
    pm_read(REG_CAPTURE_STATUS, data);
    check(data == 0, $sformatf("CAPTURE_STATUS after rst_n: 0x%08x", data));
    pm_read(REG_PM_PILOTS_X, data);
    pm_data_read(data, error);
    check(data == 0 && !error, $sformatf("CAPTURE_DATA after rst_n: 0x%08x", data));
  endtask

  // SNR from the snapshot against the channel's, at the pilot spacing of +spacing. The bound is
  // derived in the monitor's section of the specification (Signal-to-noise ratio).
  task automatic pm_snr();
    int spacing;
    int frames;
    real snr_db;
    longint go_cycle;
    bit reached;
    if (!$value$plusargs("spacing=%d", spacing)) spacing = 16;
    snr_db = 12.0;
    void'($value$plusargs("snr=%f", snr_db));
    // Enough frames for PM_SNR_PILOTS pilots per polarization
    frames = (PM_SNR_PILOTS * spacing + FRAME_LEN - HEADER_LEN - 1) / (FRAME_LEN - HEADER_LEN) + 1;
    watchdog_limit = cycle + longint'(frames + 40) * FRAME_LEN / LANES;
    $display("perfmon: SNR at S = %0d, %.1f dB, %0d frames", spacing, snr_db, frames);

    fd_channel_defaults();
    fd_channel_set_snr_db(snr_db);
    fd_channel_set_spacing(spacing);
    check(fd_channel_init(LANES, seed) == 0, "channel generator accepts the build size");
    model_on = 1'b1;
    pm_check_slips = 1'b1;
    adc_stimulus = STIM_CHANNEL;
    apb_write(REG_PM_FRAME_FORMAT, 32'(spacing) << 8);
    start_traffic();
    commit_when_idle(go_cycle);
    wait_status_bit(ST_BUSY, 1'b0, 4000, reached);
    check(reached, "commit of the pilot spacing finishes");
    fd_top_dpi_commit_done();
    wait_status_bit(ST_FRAME_LOCK, 1'b1, 2000, reached);
    check(reached, $sformatf("frame lock at S = %0d", spacing));
    apb_idle(fd_cpr_lookahead_blocks() + 200);

    pm_snapshot(PM_SNAPSHOT | PM_CLEAR);
    apb_idle(frames * FRAME_LEN / LANES);
    pm_snapshot(PM_SNAPSHOT);

    for (int pol = 0; pol < 2; pol++) begin
      logic [31:0] words[6];
      real signal;
      real error;
      real pilots;
      real measured;
      real channel;
      real spread;
      real low;
      real high;
      for (int i = 0; i < 6; i++)
        pm_read(12'(int'(REG_PM_PILOTS_X) + pol * PM_POL_STRIDE + 4 * i), words[i]);
      pilots = real'(words[0]);
      signal = real'({words[3], words[2]});
      error = real'({words[5], words[4]});
      channel = 10.0 ** (snr_db / 10.0);
      measured = error > 0.0 ? (signal - error) / error : 0.0;
      spread = pilots > 0.0 ? PM_SNR_SIGMAS / $sqrt(pilots) : 1.0;
      low = channel * 10.0 ** (-PM_SNR_MARGIN_DB / 10.0) * (1.0 - spread);
      high = channel * (1.0 + spread);
      $display("perfmon: S = %0d, %s: %0d pilots, %0d decision errors, SNR %.2f dB, bounds %.2f to %.2f dB",
               spacing, pol == 0 ? "X" : "Y", words[0], words[1], 10.0 * $log10(measured),
               10.0 * $log10(low), 10.0 * $log10(high));
      check(pilots >= real'(PM_SNR_PILOTS), $sformatf("S = %0d: %0d pilots, at least %0d", spacing,
                                                      words[0], PM_SNR_PILOTS));
      check(measured >= low && measured <= high, $sformatf(
            "S = %0d, polarization %0d: SNR %.2f dB outside %.2f to %.2f dB", spacing, pol,
            10.0 * $log10(measured), 10.0 * $log10(low), 10.0 * $log10(high)));
    end
    adc_run = 1'b0;
    apb_idle(400);
  endtask

  task automatic perfmon_run(input string name, output bit known);
    known = 1'b1;
    case (name)
      "perfmon": pm_counters();
      "perfmon_saturation": pm_saturation();
      "perfmon_snr": pm_snr();
      "capture": pm_capture();
      "capture_resets": pm_capture_resets();
      default: known = 1'b0;
    endcase
  endtask
