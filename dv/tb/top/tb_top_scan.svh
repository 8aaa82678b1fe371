// Dispersion scan through the whole slice, included in tb_top after the frequency search tests

  import "DPI-C" function int fd_top_dpi_scan_starts();
  import "DPI-C" function int fd_top_dpi_scan_reports();
  import "DPI-C" function int fd_top_dpi_scan_running();
  import "DPI-C" function int fd_top_dpi_scan_beta();
  import "DPI-C" function int fd_top_dpi_scan_coarse_winner();
  import "DPI-C" function int fd_top_dpi_scan_pending();
  import "DPI-C" function void fd_top_dpi_scan_copy();
  import "DPI-C" function int fd_top_dpi_active(input int offset);

  localparam logic [11:0] REG_SCAN_BLOCKS = 12'h144;
  localparam logic [11:0] REG_SCAN_COMMAND = 12'h148;
  localparam logic [11:0] REG_SCAN_MIN = 12'h14C;
  localparam logic [11:0] REG_SCAN_MAX = 12'h150;
  localparam logic [11:0] REG_SCAN_COARSE = 12'h154;
  localparam logic [11:0] REG_SCAN_FINE = 12'h158;
  localparam logic [11:0] REG_SCAN_BETA = 12'h308;
  localparam int IRQ_CDC_SCAN_DONE = 8;
  localparam int ST_SCAN_PENDING = 7;
  localparam int SCAN_WAIT = 384;

  // Reset range of this size, from the register map
  localparam longint SCAN_FFT_N = 4 * LANES;
  localparam longint SCAN_MIN_RESET = -(64'sd1 << 30) / SCAN_FFT_N;
  localparam longint SCAN_MAX_RESET = 31 * ((64'sd1 << 25) / SCAN_FFT_N);
  localparam longint SCAN_COARSE_RESET = (64'sd1 << 25) / SCAN_FFT_N;
  localparam longint SCAN_FINE_RESET = (64'sd1 << 22) / SCAN_FFT_N;
  localparam longint SCAN_TARGET = (64'sd1 << 33) / (SCAN_FFT_N * SCAN_FFT_N);

  // Scan seen from the compensator's ports: blocks counted from the marked start block
  bit scan_watch;
  bit scan_armed;
  bit scan_counting;
  int scan_count;
  int scan_done_pulses;
  int scan_done_count;
  int scan_model_reports;
  logic [31:0] scan_done_beta;
  logic [31:0] scan_held_beta;
  bit scan_input_last;
  longint scan_held_errors;
  longint scan_applies;
  longint scan_done_markers;

  always @(negedge clk) begin
    if (rst_n === 1'b1 && scan_watch) begin
      if (dut.cdc_ctrl_status.scan_done === 1'b1) begin
        scan_done_pulses++;
        scan_done_count = scan_counting ? scan_count : -1;
        scan_done_beta = dut.cdc_ctrl_status.scan_beta;
        scan_check(scan_input_last, "scan_done in the cycle after a valid input block");
        scan_check(scan_done_beta == 32'(fd_top_dpi_scan_beta()) &&
                  fd_top_dpi_scan_reports() == scan_model_reports + 1, $sformatf(
              "scan_done with scan_beta %0d, model result %0d after %0d reports",
              signed'(scan_done_beta), fd_top_dpi_scan_beta(), fd_top_dpi_scan_reports()));
        scan_model_reports = fd_top_dpi_scan_reports();
        scan_done_markers = markers_at_fe;
        scan_held_beta = scan_done_beta;
        scan_counting = 1'b0;
      end else if (dut.cdc_ctrl_status.scan_beta !== scan_held_beta) begin
        scan_held_errors++;
      end

      // The model has taken this block already, so its report count runs one block ahead
      scan_input_last = dut.fe_cdc_valid === 1'b1;
      if (dut.fe_cdc_valid === 1'b1) begin
        if (scan_counting) begin
          scan_count++;
        end else if (scan_armed && dut.fe_cdc_tag.commit === 1'b1) begin
          scan_armed = 1'b0;
          scan_counting = 1'b1;
          scan_count = 0;
        end
      end

      // Control clears the active one-shot fields when the marker leaves the demapper. A commit of
      // its own can follow at once, before the testbench sees busy clear, so the model must
      // clear them here or it would restart a scan on that commit's marked block.
      if (dut.dm_ctrl_status.commit_done === 1'b1) fd_top_dpi_commit_done();

      // A commit that control starts for the scan result: the model copies it with the prepare
      if (dut.ctrl_cdc_prepare === 1'b1 && fd_top_dpi_scan_pending() != 0) begin
        fd_top_dpi_scan_copy();
        scan_applies++;
      end
    end
  end

  function automatic void scan_check(input bit ok, input string what);
    check(ok, what);
    if (!ok && failed > 20) $display("FAIL cycle %0d: %s", cycle, what);
  endfunction

  task automatic scan_commit();
    longint go_cycle;
    bit reached;
    commit_when_idle(go_cycle);
    wait_status_bit(ST_BUSY, 1'b0, 4000, reached);
    check(reached, "commit completes");
    fd_top_dpi_commit_done();
  endtask

  // Channel with a dispersion, a rotation and DGD, restarted in traffic
  function automatic void scan_channel(input real beta, input real theta, input real dgd);
    fd_channel_defaults();
    fd_channel_set_snr_db(30.0);
    fd_channel_set_cd_beta(beta);
    fd_channel_set_jones(theta, 0.3, 0.0);
    if (dgd != 0.0) fd_channel_set_dgd(dgd, 0.0);
    fd_channel_set_freq_offset(0.002);
    fd_channel_set_linewidth(1.0e-5, 1.0e-5);
    fd_channel_set_idle_ppm(400.0);
    void'(fd_channel_init(LANES, seed));
  endfunction

  // One scan. With accuracy set the result must meet the compensator's accuracy target.
  task automatic scan_one(input string name, input longint injected, input real theta,
                          input real dgd, input int blocks, input longint low, input longint high,
                          input longint coarse, input longint fine, input bit accuracy,
                          input bit restart);
    int pulses;
    int reports;
    int expected_count;
    longint applies;
    longint seen;
    bit raised;
    bit reached;
    logic [31:0] data;

    scan_channel(real'(injected), theta, dgd);
    apb_idle(64);
    apb_write(REG_IRQ_STATUS, 32'(1 << IRQ_CDC_SCAN_DONE) | 32'(1 << IRQ_COMMIT_DONE));
    pulses = scan_done_pulses;
    reports = fd_top_dpi_scan_reports();
    applies = scan_applies;
    scan_done_count = -1;

    // With restart set, a long first scan on a range that misses the channel, which the second
    // start abandons. A commit can take a frame of blocks at LANES = 8.
    apb_write(REG_SCAN_BLOCKS, restart ? 32'd16384 : 32'(blocks));
    apb_write(REG_SCAN_MIN, 32'(restart ? low + 8 * coarse : low));
    apb_write(REG_SCAN_MAX, 32'(high));
    apb_write(REG_SCAN_COARSE, 32'(coarse));
    apb_write(REG_SCAN_FINE, 32'(fine));
    apb_write(REG_SCAN_COMMAND, 32'h1);
    scan_armed = 1'b1;
    scan_commit();

    // A second start while the first runs starts afresh with its own count and range
    if (restart) begin
      scan_check(fd_top_dpi_scan_running() != 0 && scan_done_pulses == pulses, $sformatf(
                 "%s: the first scan runs at the second start", name));
      apb_write(REG_SCAN_BLOCKS, 32'(blocks));
      apb_write(REG_SCAN_MIN, 32'(low));
      apb_write(REG_SCAN_COMMAND, 32'h1);
      scan_counting = 1'b0;
      scan_armed = 1'b1;
      scan_commit();
    end

    raised = 1'b0;
    for (int i = 0; i < 8 * (blocks + SCAN_WAIT) / 16 && !raised; i++) begin
      apb_idle(16);
      apb_read(REG_IRQ_STATUS, data);
      raised = data[IRQ_CDC_SCAN_DONE];
    end

    // The result is applied by a commit of control's own
    wait_status_bit(ST_BUSY, 1'b0, 4000, reached);
    scan_check(reached, $sformatf("%s: the commit that applies the result completes", name));
    fd_top_dpi_commit_done();
    apb_idle(16);

    expected_count = (blocks > 0 ? blocks : 1) - 1 + SCAN_WAIT;
    scan_check(raised, $sformatf("%s: IRQ_STATUS.CDC_SCAN_DONE", name));
    scan_check(irq === 1'b1, $sformatf("%s: irq raised", name));
    scan_check(scan_done_pulses == pulses + 1, $sformatf(
          "%s: one scan_done pulse, %0d seen", name, scan_done_pulses - pulses));
    scan_check(scan_done_count == expected_count, $sformatf(
          "%s: result on scan block %0d, expected %0d", name, scan_done_count, expected_count));
    scan_check(fd_top_dpi_scan_reports() == reports + 1, $sformatf("%s: model reports one scan", name));

    apb_read(REG_SCAN_BETA, data);
    seen = longint'(signed'(data));
    $display("scan %s: injected %0d coarse winner %0d result %0d readback %0d, error %.2f fine steps",
             name, injected, fd_top_dpi_scan_coarse_winner(), fd_top_dpi_scan_beta(), seen,
             real'(seen - injected) / real'(fine));
    scan_check(data == 32'(fd_top_dpi_scan_beta()), $sformatf("%s: CDC_SCAN_BETA holds the model result",
                                                       name));
    if (accuracy)
      scan_check(seen - injected <= SCAN_TARGET && injected - seen <= SCAN_TARGET, $sformatf(
                 "%s: CDC_SCAN_BETA %0d within %0d of the injected %0d", name, seen, SCAN_TARGET,
                 injected));

    // Applied: both copies of CDC_BETA, one marked block and COMMIT_DONE, no request left
    scan_check(scan_applies == applies + 1, $sformatf("%s: one commit applies the result", name));
    scan_check(markers_at_fe == scan_done_markers + 1, $sformatf(
          "%s: one marked block after scan_done, %0d seen", name, markers_at_fe - scan_done_markers));
    apb_read(REG_CDC_BETA, data);
    scan_check(data == 32'(seen), $sformatf("%s: CDC_BETA shadow 0x%08x takes the result", name, data));
    scan_check(fd_top_dpi_active(32'h140) == int'(seen), $sformatf("%s: model active CDC_BETA", name));
    apb_read(REG_IRQ_STATUS, data);
    scan_check(data[IRQ_COMMIT_DONE], $sformatf("%s: COMMIT_DONE after the apply commit", name));
    apb_read(REG_STATUS, data);
    scan_check(!data[ST_SCAN_PENDING] && !data[ST_BUSY], $sformatf(
          "%s: STATUS 0x%02x without a pending scan or commit", name, data[7:0]));
    scan_check(fd_top_dpi_scan_pending() == 0, $sformatf("%s: model request served", name));
    apb_write(REG_IRQ_STATUS, 32'(1 << IRQ_CDC_SCAN_DONE) | 32'(1 << IRQ_COMMIT_DONE));
  endtask

  task automatic scan_test();
    longint fine;
    longint markers;
    logic [31:0] data;
    model_on = 1'b1;
    scan_watch = 1'b1;
    scan_held_beta = 32'h0;
    fd_channel_defaults();
    scan_check(fd_channel_init(LANES, seed) == 0, "channel generator accepts the build size");
    adc_stimulus = STIM_CHANNEL;
    watchdog_limit = cycle + 64 * longint'(SCAN_WAIT + 64) + 2 * 16384 + 64 * FRAME_LEN / LANES;

    // Reset range of the scan registers
    apb_read(REG_SCAN_MIN, data);
    scan_check(data == 32'(SCAN_MIN_RESET), $sformatf("CDC_SCAN_MIN resets to 0x%08x", data));
    apb_read(REG_SCAN_MAX, data);
    scan_check(data == 32'(SCAN_MAX_RESET), $sformatf("CDC_SCAN_MAX resets to 0x%08x", data));
    apb_read(REG_SCAN_COARSE, data);
    scan_check(data == 32'(SCAN_COARSE_RESET), $sformatf("CDC_SCAN_COARSE resets to 0x%08x", data));
    apb_read(REG_SCAN_FINE, data);
    scan_check(data == 32'(SCAN_FINE_RESET), $sformatf("CDC_SCAN_FINE resets to 0x%08x", data));

    apb_write(REG_IRQ_ENABLE, 32'(1 << IRQ_CDC_SCAN_DONE));
    start_traffic();
    apb_idle(4 * FRAME_LEN / LANES);
    scan_commit();

    // Both ends of the range, near zero, a 45 degree rotation and half a symbol of DGD
    fine = SCAN_FINE_RESET;
    scan_one("low end", SCAN_MIN_RESET + 3 * fine, 0.4, 0.0, 16, SCAN_MIN_RESET, SCAN_MAX_RESET,
             SCAN_COARSE_RESET, fine, 1'b1, 1'b1);
    scan_one("high end", SCAN_MAX_RESET - 3 * fine, 0.4, 0.0, 16, SCAN_MIN_RESET, SCAN_MAX_RESET,
             SCAN_COARSE_RESET, fine, 1'b1, 1'b0);
    scan_one("near zero", fine / 3, 0.4, 0.0, 16, SCAN_MIN_RESET, SCAN_MAX_RESET,
             SCAN_COARSE_RESET, fine, 1'b1, 1'b0);
    scan_one("45 degrees", 7 * SCAN_COARSE_RESET + fine / 2, E2E_PI / 4.0, 0.0, 16,
             SCAN_MIN_RESET, SCAN_MAX_RESET, SCAN_COARSE_RESET, fine, 1'b1, 1'b0);
    scan_one("half a symbol of DGD", -9 * SCAN_COARSE_RESET - fine / 2, 0.4, 0.5, 16,
             SCAN_MIN_RESET, SCAN_MAX_RESET, SCAN_COARSE_RESET, fine, 1'b1, 1'b0);

    // A narrow range of a few coarse steps, and CDC_SCAN_BLOCKS = 0 acting as one block
    scan_one("narrow range", 3 * SCAN_COARSE_RESET + fine, 0.4, 0.0, 64, SCAN_COARSE_RESET,
             5 * SCAN_COARSE_RESET + fine / 2, SCAN_COARSE_RESET / 2, fine / 2, 1'b1, 1'b0);
    scan_one("one block", 2 * SCAN_COARSE_RESET, 0.4, 0.0, 0, SCAN_MIN_RESET, SCAN_MAX_RESET,
             SCAN_COARSE_RESET, fine, 1'b0, 1'b0);

    // Without a start no scan runs and a commit changes nothing of the result
    markers = scan_done_pulses;
    apb_write(REG_SCAN_BLOCKS, 32'h10);
    scan_commit();
    apb_idle(2 * SCAN_WAIT);
    scan_check(scan_done_pulses == markers, "no scan_done without SCAN_START");
    scan_check(fd_top_dpi_scan_starts() == 8, $sformatf("model started %0d scans",
                                                   fd_top_dpi_scan_starts()));
    scan_check(scan_held_errors == 0, $sformatf(
          "scan_beta held between results, %0d cycles differ", scan_held_errors));
    adc_run = 1'b0;
    apb_idle(400);
  endtask

  task automatic scan_run(input string name, output bit known);
    known = 1'b1;
    case (name)
      "scan": scan_test();
      default: known = 1'b0;
    endcase
  endtask
