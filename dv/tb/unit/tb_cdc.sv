// Dispersion compensator unit test against the reference model
module tb_cdc;
  import fd_pkg::*;
  import fd_model_dpi_pkg::*;

  localparam int STAGES = $clog2(FFT_N);
  localparam int LATENCY_BLOCK = 6 * STAGES - 5;
  localparam int LATENCY_TONE = 3 * STAGES + STAGES / 2;
  localparam int FILL_CYCLES = FFT_N / 4 + 2;
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int SCAN_WAIT = 384;
  localparam int SCAN_BINS = LANES / 2;
  localparam int SCAN_FIRST_BIN = 3 * LANES / 4;
  localparam int SCAN_LOW = -((1 << 30) / FFT_N);
  localparam int SCAN_COARSE = (1 << 25) / FFT_N;
  localparam int SCAN_HIGH = 31 * SCAN_COARSE;
  localparam int SCAN_FINE = (1 << 22) / FFT_N;
  // Accuracy target of the specification, four samples of full-band pulse spread
  localparam int SCAN_TARGET = int'((64'd1 << 33) / (FFT_N * FFT_N));

  `include "fd_tb_clock.svh"

  logic fe_cdc_valid;
  sample_block_t fe_cdc_block;
  block_tag_t fe_cdc_tag;
  cdc_cfg_t ctrl_cdc_cfg;
  logic ctrl_cdc_prepare;
  logic cdc_tr_valid;
  sample_block_t cdc_tr_block;
  block_tag_t cdc_tr_tag;
  tone_fb_t cdc_tr_tone;
  cdc_status_t cdc_ctrl_status;

  fd_cdc dut (
      .clk(clk),
      .rst_n(rst_n),
      .fe_cdc_valid(fe_cdc_valid),
      .fe_cdc_block(fe_cdc_block),
      .fe_cdc_tag(fe_cdc_tag),
      .ctrl_cdc_cfg(ctrl_cdc_cfg),
      .ctrl_cdc_prepare(ctrl_cdc_prepare),
      .cdc_tr_valid(cdc_tr_valid),
      .cdc_tr_block(cdc_tr_block),
      .cdc_tr_tag(cdc_tr_tag),
      .cdc_tr_tone(cdc_tr_tone),
      .cdc_ctrl_status(cdc_ctrl_status)
  );

  typedef struct {
    sample_block_t block;
    block_tag_t tag;
    tone_fb_t tone;
    longint cycle;
  } expected_t;

  typedef struct {
    int beta;
    longint cycle;
  } scan_report_t;

  expected_t expected_blocks[$];
  expected_t expected_tones[$];
  scan_report_t expected_reports[$];
  longint expected_starts[$];
  int scan_beta_held;
  int reports_seen;
  sample_block_t last_sent;
  int seed;
  int idle_percent;
  int seq_next;
  int blocks_out;
  int tones_out;
  int marked_in_flight;
  int blocks_sent;
  int stim_block;
  real tone_phase[SCAN_BINS];

  // Output monitor
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (cdc_tr_valid === 1'b1) begin
        expected_t expected;
        if (expected_blocks.size() == 0) begin
          check(1'b0, "output block without an input block");
        end else begin
          expected = expected_blocks.pop_front();
          check(cdc_tr_block == expected.block, $sformatf(
                "block seq %0d bit-exact", expected.tag.seq));
          if (cdc_tr_block != expected.block) show_difference(expected.block, cdc_tr_block);
          check(cdc_tr_tag == expected.tag, $sformatf(
                "tag seq %0d, seen seq %0d commit %0b",
                expected.tag.seq,
                cdc_tr_tag.seq,
                cdc_tr_tag.commit
                ));
          check(cycle - expected.cycle == longint'(LATENCY_BLOCK), $sformatf(
                "block latency %0d, expected %0d", cycle - expected.cycle, LATENCY_BLOCK));
          if (expected.tag.commit) marked_in_flight--;
          blocks_out++;
        end
      end
      if (cdc_tr_tone.valid === 1'b1) begin
        expected_t expected;
        if (expected_tones.size() == 0) begin
          check(1'b0, "tone without an input block");
        end else begin
          expected = expected_tones.pop_front();
          check(cdc_tr_tone == expected.tone, $sformatf("tone seq %0d bit-exact", expected.tone.seq
                ));
          if (cdc_tr_tone != expected.tone) show_tone(expected.tone, cdc_tr_tone);
          check(cycle - expected.cycle == longint'(LATENCY_TONE), $sformatf(
                "tone latency %0d, expected %0d", cycle - expected.cycle, LATENCY_TONE));
          tones_out++;
        end
      end
      if (cdc_ctrl_status.scan_started === 1'b1) begin
        check(expected_starts.size() != 0 && cycle - expected_starts[0] == 1,
              "scan_started in the cycle after scan block 0");
        if (expected_starts.size() != 0) void'(expected_starts.pop_front());
      end else if (expected_starts.size() != 0 && cycle - expected_starts[0] >= 1) begin
        check(1'b0, "scan_started missing after scan block 0");
        void'(expected_starts.pop_front());
      end
      if (cdc_ctrl_status.scan_done === 1'b1) begin
        scan_report_t report;
        if (expected_reports.size() == 0) begin
          check(1'b0, "scan_done without a reporting block");
        end else begin
          report = expected_reports.pop_front();
          check(cdc_ctrl_status.scan_beta == report.beta, $sformatf(
                "scan_beta %0d, expected %0d", cdc_ctrl_status.scan_beta, report.beta));
          check(cycle - report.cycle == 1, $sformatf(
                "scan_done %0d cycles after the reporting block, expected 1", cycle - report.cycle
                ));
          scan_beta_held = report.beta;
          reports_seen++;
        end
      end else begin
        check(cdc_ctrl_status.scan_done === 1'b0 && cdc_ctrl_status.scan_beta == scan_beta_held,
              $sformatf("scan_beta held at %0d, seen %0d", scan_beta_held, cdc_ctrl_status.scan_beta
              ));
      end
    end
  end

  function automatic void show_difference(input sample_block_t expected, input sample_block_t seen);
    for (int i = 0; i < SPB; i++) begin
      if (expected.x[i] != seen.x[i] || expected.y[i] != seen.y[i]) begin
        $display(
            "  first difference at sample %0d: expected x (%0d, %0d) y (%0d, %0d), seen x (%0d, %0d) y (%0d, %0d)",
            i, int'(expected.x[i].re), int'(expected.x[i].im), int'(expected.y[i].re),
            int'(expected.y[i].im), int'(seen.x[i].re), int'(seen.x[i].im), int'(seen.y[i].re),
            int'(seen.y[i].im));
        break;
      end
    end
  endfunction

  function automatic void show_tone(input tone_fb_t expected, input tone_fb_t seen);
    $display("  expected seq %0d xx (%0d, %0d) xy (%0d, %0d) yx (%0d, %0d) yy (%0d, %0d)",
             expected.seq, expected.xx.re, expected.xx.im, expected.xy.re, expected.xy.im,
             expected.yx.re, expected.yx.im, expected.yy.re, expected.yy.im);
    $display("  seen     seq %0d xx (%0d, %0d) xy (%0d, %0d) yx (%0d, %0d) yy (%0d, %0d)",
             seen.seq, seen.xx.re, seen.xx.im, seen.xy.re, seen.xy.im, seen.yx.re, seen.yx.im,
             seen.yy.re, seen.yy.im);
  endfunction

  // Stimulus
  task automatic idle_cycle();
    @(negedge clk);
    fe_cdc_valid = 1'b0;
    fe_cdc_block = 'x;
    ctrl_cdc_prepare = 1'b0;
  endtask

  task automatic random_idle();
    if (int'($urandom_range(99)) < idle_percent) begin
      int length;
      length = ($urandom_range(15) == 0) ? int'($urandom_range(40, 1)) : 1;
      repeat (length) idle_cycle();
    end
  endtask

  task automatic send_block(input sample_block_t block, input bit commit);
    expected_t expected;
    bit [31:0] out_tag;
    int scan_started;
    int scan_done;
    int scan_beta;
    @(negedge clk);
    fe_cdc_valid = 1'b1;
    fe_cdc_block = block;
    fe_cdc_tag.seq = SEQ_W'(seq_next);
    fe_cdc_tag.commit = commit;
    fe_cdc_tag.drop = 1'($urandom_range(1));
    ctrl_cdc_prepare = 1'b0;
    fd_dpi_cdc_cfg(ctrl_cdc_cfg);
    fd_dpi_cdc_block(block, int'(fe_cdc_tag), expected.block, out_tag, expected.tone);
    fd_dpi_cdc_scan(scan_started, scan_done, scan_beta);
    if (scan_started != 0) expected_starts.push_back(cycle);
    if (scan_done != 0) expected_reports.push_back('{beta: scan_beta, cycle: cycle});
    expected.tag   = block_tag_t'(out_tag[$bits(block_tag_t)-1:0]);
    expected.cycle = cycle;
    expected_blocks.push_back(expected);
    expected_tones.push_back(expected);
    if (commit) marked_in_flight++;
    last_sent = block;
    seq_next  = (seq_next + 1) % (1 << SEQ_W);
    blocks_sent++;
  endtask

  task automatic apply_reset(input int length);
    @(negedge clk);
    rst_n = 1'b0;
    fe_cdc_valid = 1'b0;
    ctrl_cdc_prepare = 1'b0;
    expected_blocks.delete();
    expected_tones.delete();
    expected_reports.delete();
    expected_starts.delete();
    scan_beta_held = 0;
    last_sent = '0;
    marked_in_flight = 0;
    repeat (length) @(negedge clk);
    fd_dpi_cdc_reset();
    seq_next = 0;
    rst_n = 1'b1;
    check(cdc_ctrl_status.bank_ready === 1'b1, "bank_ready after reset");
  endtask

  // Control's commit: prepare, wait for the bank, mark the next block
  task automatic prepare(input int beta);
    int low_cycles;
    while (marked_in_flight != 0) random_traffic_block(1'b0);
    @(negedge clk);
    ctrl_cdc_cfg.beta = beta;
    ctrl_cdc_prepare = 1'b1;
    fe_cdc_valid = 1'b0;
    fd_dpi_cdc_prepare(beta);
    @(negedge clk);
    ctrl_cdc_prepare = 1'b0;
    low_cycles = 0;
    while (cdc_ctrl_status.bank_ready !== 1'b1 && low_cycles < 4 * FFT_N) begin
      low_cycles++;
      random_traffic_block(1'b0);
    end
    check(cdc_ctrl_status.bank_ready === 1'b1, "bank_ready returns");
  endtask

  // Measures the fill time without traffic
  task automatic prepare_timed(input int beta);
    int low_cycles;
    while (marked_in_flight != 0) random_traffic_block(1'b0);
    @(negedge clk);
    ctrl_cdc_cfg.beta = beta;
    ctrl_cdc_prepare = 1'b1;
    fe_cdc_valid = 1'b0;
    fd_dpi_cdc_prepare(beta);
    low_cycles = 0;
    @(negedge clk);
    ctrl_cdc_prepare = 1'b0;
    while (cdc_ctrl_status.bank_ready !== 1'b1 && low_cycles < 4 * FFT_N) begin
      low_cycles++;
      @(negedge clk);
    end
    check(low_cycles == FILL_CYCLES, $sformatf(
          "bank_ready low for %0d cycles, expected %0d", low_cycles, FILL_CYCLES));
  endtask

  function automatic sample_block_t random_block(input int amplitude);
    sample_block_t block;
    for (int i = 0; i < SPB; i++) begin
      block.x[i].re = random_component(amplitude);
      block.x[i].im = random_component(amplitude);
      block.y[i].re = random_component(amplitude);
      block.y[i].im = random_component(amplitude);
    end
    return block;
  endfunction

  task automatic random_traffic_block(input bit commit);
    int amplitude;
    int choice;
    choice = int'($urandom_range(9));
    case (choice)
      0: amplitude = 2047;
      1: amplitude = 64;
      default: amplitude = 900;
    endcase
    random_idle();
    send_block(random_block(amplitude), commit);
  endtask

  // With the flat table the output is the input delayed by LANES samples, a few LSB off
  function automatic int delayed_deviation(input sample_block_t previous,
                                           input sample_block_t current, input sample_block_t seen);
    int worst;
    worst = 0;
    for (int i = 0; i < SPB; i++) begin
      cplx_t x_ref;
      cplx_t y_ref;
      x_ref = (i < LANES) ? previous.x[SPB-LANES+i] : current.x[i-LANES];
      y_ref = (i < LANES) ? previous.y[SPB-LANES+i] : current.y[i-LANES];
      worst = max_int(worst, abs_int(int'(x_ref.re) - int'(seen.x[i].re)));
      worst = max_int(worst, abs_int(int'(x_ref.im) - int'(seen.x[i].im)));
      worst = max_int(worst, abs_int(int'(y_ref.re) - int'(seen.y[i].re)));
      worst = max_int(worst, abs_int(int'(y_ref.im) - int'(seen.y[i].im)));
    end
    return worst;
  endfunction

  function automatic int abs_int(input int value);
    return value < 0 ? -value : value;
  endfunction

  function automatic int max_int(input int a, input int b);
    return a > b ? a : b;
  endfunction

  // Directed blocks through the flat table, checked against a plain delay as well
  task automatic directed_flat(input string name, input sample_block_t blocks[$],
                               input int commit_index = -1);
    sample_block_t previous;
    previous = last_sent;
    foreach (blocks[b]) begin
      expected_t expected;
      int deviation;
      send_block(blocks[b], b == commit_index);
      expected  = expected_blocks[$];
      deviation = delayed_deviation(previous, blocks[b], expected.block);
      check(deviation <= 8, $sformatf(
            "%s block %0d: model output is the input delayed by LANES (off by %0d)",
            name,
            b,
            deviation
            ));
      previous = blocks[b];
      if ($urandom_range(1) == 1) idle_cycle();
    end
  endtask

  task automatic drain();
    int wait_cycles;
    wait_cycles = 0;
    while ((expected_blocks.size() != 0 || expected_tones.size() != 0) && wait_cycles < 4 * LATENCY_BLOCK) begin
      idle_cycle();
      wait_cycles++;
    end
    check(expected_blocks.size() == 0, $sformatf(
          "%0d blocks missing at drain", expected_blocks.size()));
    check(expected_tones.size() == 0, $sformatf("%0d tones missing at drain", expected_tones.size()
          ));
  endtask


  // Scan stimulus. Each window bin m carries a tone pair, at m and at m + FFT_N/2, whose second
  // tone is turned by the candidate ramp of beta0 at that bin. The pair sits on X for even and on
  // Y for odd window bins, or, with crossed set, its second tone moves to the other polarization,
  // which leaves only the xy and yx products, as at half a symbol of DGD after a 45° rotation.
  function automatic sample_block_t scan_block(input int beta0, input bit crossed, input int noise);
    sample_block_t block;
    real amplitude;
    real two_pi;
    amplitude = 1600.0 / SCAN_BINS;
    two_pi = 2.0 * $acos(-1.0);
    for (int i = 0; i < SPB; i++) begin
      real sum_re[2];
      real sum_im[2];
      longint t;
      t = longint'(stim_block) * SPB + i;
      sum_re = '{0.0, 0.0};
      sum_im = '{0.0, 0.0};
      for (int w = 0; w < SCAN_BINS; w++) begin
        longint m;
        longint ramp_turns;
        real first;
        real second;
        int own;
        int partner;
        m = SCAN_FIRST_BIN + w;
        ramp_turns = (longint'(beta0) * FFT_N * w) & 64'hFFFF_FFFF;
        own = w % 2;
        partner = crossed ? 1 - own : own;
        first = two_pi * real'((m * t) % FFT_N) / FFT_N + tone_phase[w];
        second = two_pi * real'(((m + FFT_N / 2) * t) % FFT_N) / FFT_N + tone_phase[w]
            + two_pi * real'(ramp_turns) / 4294967296.0;
        sum_re[own] += amplitude * $cos(first);
        sum_im[own] += amplitude * $sin(first);
        sum_re[partner] += amplitude * $cos(second);
        sum_im[partner] += amplitude * $sin(second);
      end
      block.x[i].re = comp_t'($rtoi($floor(sum_re[0] + 0.5)) + int'(random_component(noise)));
      block.x[i].im = comp_t'($rtoi($floor(sum_im[0] + 0.5)) + int'(random_component(noise)));
      block.y[i].re = comp_t'($rtoi($floor(sum_re[1] + 0.5)) + int'(random_component(noise)));
      block.y[i].im = comp_t'($rtoi($floor(sum_im[1] + 0.5)) + int'(random_component(noise)));
    end
    stim_block++;
    return block;
  endfunction

  task automatic scan_settings(input int scan_blocks, input int low, input int high,
                               input int coarse, input int fine);
    ctrl_cdc_cfg.scan_blocks = 16'(scan_blocks);
    ctrl_cdc_cfg.scan_min = low;
    ctrl_cdc_cfg.scan_max = high;
    ctrl_cdc_cfg.scan_coarse = 24'(coarse);
    ctrl_cdc_cfg.scan_fine = 24'(fine);
  endtask

  // Control's commit that carries scan_start, on the next block of the stimulus
  task automatic start_scan(input int beta0, input bit crossed, input int noise);
    prepare(ctrl_cdc_cfg.beta);
    ctrl_cdc_cfg.scan_start = 1'b1;
    random_idle();
    send_block(scan_block(beta0, crossed, noise), 1'b1);
  endtask

  // One scan from its start to its report. A second marked start is sent restart_at blocks after
  // block 0 when restart_at is positive. It abandons the first scan, unless it comes on the
  // reporting block, which still reports the first.
  task automatic scan_case(input string name, input int beta0, input bit crossed, input int noise,
                           input int tolerance, input int restart_at = 0);
    int first_block;
    int reports_before;
    int span;
    int reports_expected;
    int first_low;
    reports_before = reports_seen;
    first_low = ctrl_cdc_cfg.scan_min;
    for (int w = 0; w < SCAN_BINS; w++) tone_phase[w] = real'($urandom_range(6283)) / 1000.0;
    start_scan(beta0, crossed, noise);
    first_block = blocks_sent - 1;
    span = ((ctrl_cdc_cfg.scan_blocks == 0) ? 1 : int'(ctrl_cdc_cfg.scan_blocks)) - 1 + SCAN_WAIT;
    reports_expected = (restart_at >= span) ? 2 : 1;
    if (restart_at > 0) span = restart_at + span;
    while (blocks_sent - first_block <= span) begin
      if (blocks_sent - first_block == 2 || blocks_sent - first_block == restart_at + 2) begin
        ctrl_cdc_cfg.scan_start = 1'b0;
        ctrl_cdc_cfg.scan_min   = first_low;
      end
      if (restart_at > 0 && blocks_sent - first_block == restart_at - 30) begin
        prepare(ctrl_cdc_cfg.beta);
        while (blocks_sent - first_block < restart_at) begin
          random_idle();
          send_block(scan_block(beta0, crossed, noise), 1'b0);
        end
        // The second start moves the minimum, which only a scan it starts may use
        ctrl_cdc_cfg.scan_start = 1'b1;
        ctrl_cdc_cfg.scan_min   = first_low + 8 * int'(ctrl_cdc_cfg.scan_coarse);
        send_block(scan_block(beta0, crossed, noise), 1'b1);
      end else begin
        random_idle();
        send_block(scan_block(beta0, crossed, noise), 1'b0);
      end
    end
    repeat (3) idle_cycle();
    check(
        reports_seen - reports_before == reports_expected, $sformatf(
        "%s: %0d scan reports, expected %0d", name, reports_seen - reports_before, reports_expected
        ));
    if (tolerance >= 0) begin
      check(abs_int(scan_beta_held - beta0) <= tolerance, $sformatf(
            "%s: scan_beta %0d within %0d of %0d", name, scan_beta_held, tolerance, beta0));
    end
    $display("%s: scan_beta %0d for beta0 %0d, %0.2f fine steps off", name, scan_beta_held, beta0,
             real'(abs_int(scan_beta_held - beta0)) / real'(ctrl_cdc_cfg.scan_fine));
  endtask

  function automatic real tone_determinant(input tone_fb_t tone);
    real re;
    real im;
    re = real'(tone.xx.re) * real'(tone.yy.re) - real'(tone.xx.im) * real'(tone.yy.im)
        - real'(tone.xy.re) * real'(tone.yx.re) + real'(tone.xy.im) * real'(tone.yx.im);
    im = real'(tone.xx.re) * real'(tone.yy.im) + real'(tone.xx.im) * real'(tone.yy.re)
        - real'(tone.xy.re) * real'(tone.yx.im) - real'(tone.xy.im) * real'(tone.yx.re);
    return $sqrt(re * re + im * im);
  endfunction

  // Determinant magnitude of the model's tone after a marked block and a few more of the stimulus
  task automatic dispersed_tone_run(input int beta, input int beta0, output real magnitude);
    prepare(beta);
    send_block(scan_block(beta0, 1'b0, 0), 1'b1);
    repeat (4) begin
      random_idle();
      send_block(scan_block(beta0, 1'b0, 0), 1'b0);
    end
    magnitude = tone_determinant(expected_tones[$].tone);
  endtask

  // The window products of beta0 turn by one whole turn across the window, so the tone of the
  // dispersed stimulus vanishes on the flat table. The table for beta0 must bring back the
  // strength of the undispersed tone.
  task automatic dispersed_tone();
    int  beta0;
    real reference;
    real flat;
    real matched;
    beta0 = int'((64'd1 << 32) / (FFT_N * SCAN_BINS));
    for (int w = 0; w < SCAN_BINS; w++) tone_phase[w] = real'($urandom_range(6283)) / 1000.0;
    dispersed_tone_run(0, 0, reference);
    dispersed_tone_run(0, beta0, flat);
    dispersed_tone_run(beta0, beta0, matched);
    check(reference > 0.0 && flat < 0.05 * reference, $sformatf(
          "dispersed tone on the flat table: determinant %0.4g of %0.4g", flat, reference));
    check(matched > 0.9 * reference, $sformatf(
          "dispersed tone with the table for beta %0d: determinant %0.4g of %0.4g",
          beta0,
          matched,
          reference
          ));
    $display("dispersed tone, beta %0d: flat %0.4g, matched %0.4g, undispersed %0.4g", beta0, flat,
             matched, reference);
  endtask

  // The dispersion scan, each case bit-exact with the model at every block
  task automatic scan_tests();
    int close;
    idle_percent = 25;
    ctrl_cdc_cfg.beta = 0;
    scan_settings(16, SCAN_LOW, SCAN_HIGH, SCAN_COARSE, SCAN_FINE);
    close = SCAN_TARGET;

    // Own products, then the result applied through the banks as control would
    scan_case("own products", SCAN_HIGH / 8 * 3, 1'b0, 20, close);
    prepare(scan_beta_held);
    random_traffic_block(1'b1);
    repeat (20) random_traffic_block(1'b0);

    // Cross products only, where xx + yy vanishes in every bin
    scan_settings(8, SCAN_LOW, SCAN_HIGH, SCAN_COARSE, SCAN_FINE);
    scan_case("crossed products", SCAN_LOW / 5 * 3, 1'b1, 20, close);

    // A start while the scan runs abandons it, one on its reporting block starts a new scan
    scan_settings(4, SCAN_LOW, SCAN_HIGH, SCAN_COARSE, SCAN_FINE);
    scan_case("start while running", SCAN_HIGH / 3, 1'b0, 20, close, 200);
    scan_case("start on the reporting block", -SCAN_HIGH / 7, 1'b0, 20, close, 4 - 1 + SCAN_WAIT);

    // Near the top of the range the fine candidates are clamped
    scan_settings(16, SCAN_LOW, SCAN_HIGH, SCAN_COARSE, SCAN_FINE);
    scan_case("top of the range", SCAN_HIGH - SCAN_FINE, 1'b0, 20, close);

    // A narrow range with a small step stops at 64 coarse candidates
    scan_settings(2, SCAN_COARSE, 2 * SCAN_HIGH, SCAN_FINE, SCAN_FINE / 8);
    scan_case("64 coarse candidates", 40 * SCAN_FINE, 1'b0, 20, -1);

    // scan_blocks 0 acts as 1, and a maximum below the minimum leaves one candidate
    scan_settings(0, SCAN_COARSE, -SCAN_COARSE, SCAN_COARSE, SCAN_FINE);
    scan_case("single candidate", 0, 1'b0, 20, -1);
    check(scan_beta_held == SCAN_COARSE, $sformatf(
          "single candidate: scan_beta %0d, expected the minimum", scan_beta_held));

    // Noise only
    scan_settings(16, SCAN_LOW, SCAN_HIGH, SCAN_COARSE, SCAN_FINE);
    begin
      int reports_before;
      reports_before = reports_seen;
      prepare(ctrl_cdc_cfg.beta);
      ctrl_cdc_cfg.scan_start = 1'b1;
      random_traffic_block(1'b1);
      random_traffic_block(1'b0);
      ctrl_cdc_cfg.scan_start = 1'b0;
      repeat (16 + SCAN_WAIT) random_traffic_block(1'b0);
      repeat (3) idle_cycle();
      check(reports_seen == reports_before + 1, "noise only: one scan report");
    end

    // Reset during a scan loses it
    begin
      int reports_before;
      start_scan(SCAN_HIGH / 2, 1'b0, 20);
      send_block(scan_block(SCAN_HIGH / 2, 1'b0, 20), 1'b0);
      ctrl_cdc_cfg.scan_start = 1'b0;
      repeat (100) send_block(scan_block(SCAN_HIGH / 2, 1'b0, 20), 1'b0);
      apply_reset(3);
      reports_before = reports_seen;
      repeat (SCAN_WAIT + 20) random_traffic_block(1'b0);
      repeat (3) idle_cycle();
      check(reports_seen == reports_before, "no scan report after a reset");
      check(cdc_ctrl_status.scan_beta == 0, "scan_beta is 0 after a reset");
    end
    drain();
  endtask

  initial begin
    sample_block_t blocks[$];
    sample_block_t block;
    int beta_list[$];
    bit run_scan;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    run_scan = $test$plusargs("scan");
    void'($urandom(seed));
    cycle = 0;
    seq_next = 0;
    blocks_sent = 0;
    stim_block = 0;
    reports_seen = 0;
    idle_percent = 25;
    marked_in_flight = 0;
    rst_n = 1'b0;
    fe_cdc_valid = 1'b0;
    fe_cdc_tag = '0;
    ctrl_cdc_prepare = 1'b0;
    ctrl_cdc_cfg = '0;
    check_layout();
    apply_reset(4);

    if (run_scan) begin
      scan_tests();
      check(reports_seen >= 8, $sformatf("%0d scan reports compared", reports_seen));
      finish_report();
    end

    // Impulses on each polarization and component
    blocks.delete();
    block = '0;
    block.x[3].re = 12'sd1000;
    block.y[SPB-1].im = -12'sd800;
    blocks.push_back(block);
    blocks.push_back('0);
    block = '0;
    block.x[LANES].im = 12'sd2047;
    block.y[0].re = -12'sd2048;
    blocks.push_back(block);
    blocks.push_back('0);
    blocks.push_back('0);
    directed_flat("impulse", blocks);

    // Tones at a few bins
    for (int tone_index = 0; tone_index < 4; tone_index++) begin
      int bin;
      bin = (tone_index == 0) ? 1 : (tone_index == 1) ? 7 : (tone_index == 2) ? FFT_N / 4 + 1 : FFT_N / 2 - 3;
      blocks.delete();
      for (int b = 0; b < 4; b++) begin
        for (int i = 0; i < SPB; i++) begin
          int phase;
          int trig;
          phase = ((b * SPB + i) * bin * 65536 / FFT_N) % 65536;
          trig = fd_dpi_trig(phase);
          block.x[i].re = comp_t'((trig >>> 16) / 5);
          block.x[i].im = comp_t'(int'($signed(trig[15:0])) / 5);
          block.y[i].re = comp_t'(int'($signed(trig[15:0])) / 4);
          block.y[i].im = comp_t'(-(trig >>> 16) / 4);
        end
        blocks.push_back(block);
      end
      directed_flat($sformatf("tone bin %0d", bin), blocks);
    end
    drain();

    // Clock tone of a dispersed channel
    dispersed_tone();
    prepare(32'sd0);
    random_traffic_block(1'b1);
    drain();

    // Random traffic on the flat table
    repeat (60) random_traffic_block(1'b0);

    // A swap between two flat banks leaves the delayed stream untouched across the marked block
    prepare(32'sd0);
    blocks.delete();
    repeat (8) blocks.push_back(random_block(900));
    directed_flat("flat bank swap", blocks, 4);

    // Fill timing without traffic, then a commit
    prepare_timed(32'sd1200);
    repeat (3) random_traffic_block(1'b0);
    random_traffic_block(1'b1);
    repeat (20) random_traffic_block(1'b0);

    // Dispersion changes with commits during traffic
    beta_list = '{-32'sd5000, 32'sd70000, -32'sd2000000, 32'sd123456789};
    foreach (beta_list[i]) begin
      prepare(beta_list[i]);
      repeat (int'($urandom_range(3))) random_traffic_block(1'b0);
      random_traffic_block(1'b1);
      repeat (int'($urandom_range(30, 5))) random_traffic_block(1'b0);
    end

    // A second commit without a prepare returns to the previous table
    while (marked_in_flight != 0) random_traffic_block(1'b0);
    random_traffic_block(1'b1);
    repeat (10) random_traffic_block(1'b0);

    // A prepare during a fill restarts it with the new beta
    while (marked_in_flight != 0) random_traffic_block(1'b0);
    @(negedge clk);
    fe_cdc_valid = 1'b0;
    ctrl_cdc_cfg.beta = 32'sd999;
    ctrl_cdc_prepare = 1'b1;
    fd_dpi_cdc_prepare(32'sd999);
    repeat (3) idle_cycle();
    @(negedge clk);
    ctrl_cdc_cfg.beta = -32'sd77777;
    ctrl_cdc_prepare  = 1'b1;
    fd_dpi_cdc_prepare(-32'sd77777);
    idle_cycle();
    while (cdc_ctrl_status.bank_ready !== 1'b1) random_traffic_block(1'b0);
    random_traffic_block(1'b1);
    repeat (20) random_traffic_block(1'b0);

    // Reset in mid-traffic, with blocks and a fill in flight
    prepare(32'sd4321);
    random_traffic_block(1'b1);
    repeat (5) random_traffic_block(1'b0);
    while (marked_in_flight != 0) random_traffic_block(1'b0);
    @(negedge clk);
    fe_cdc_valid = 1'b0;
    ctrl_cdc_cfg.beta = 32'sd31415;
    ctrl_cdc_prepare = 1'b1;
    send_block(random_block(900), 1'b0);
    send_block(random_block(900), 1'b0);
    apply_reset(3);
    repeat (30) random_traffic_block(1'b0);
    prepare(-32'sd31415);
    random_traffic_block(1'b1);

    // Long random run with bursty idles
    idle_percent = 50;
    repeat (600) random_traffic_block(1'b0);
    idle_percent = 5;
    repeat (1000) random_traffic_block(1'b0);
    drain();

    check(blocks_out > 300, $sformatf("%0d blocks compared", blocks_out));
    check(tones_out >= blocks_out, $sformatf("%0d tones compared", tones_out));
    finish_report();
  end
endmodule
