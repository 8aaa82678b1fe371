// Front end unit test against the reference model
module tb_frontend;
  import fd_pkg::*;
  import fd_model_dpi_pkg::*;

  localparam int LATENCY_BLOCK = 9;
  localparam longint WATCHDOG_CYCLES = 200000;
  localparam real PI = 3.14159265358979323846;
  localparam int TONES = 3;

  logic clk;
  logic rst_n;
  logic adc_fe_valid;
  adc_vec_t adc_fe_xi;
  adc_vec_t adc_fe_xq;
  adc_vec_t adc_fe_yi;
  adc_vec_t adc_fe_yq;
  fe_cfg_t ctrl_fe_cfg;
  logic ctrl_fe_commit;
  logic fe_cdc_valid;
  sample_block_t fe_cdc_block;
  block_tag_t fe_cdc_tag;
  fe_status_t fe_ctrl_status;
  logic fe_ctrl_marked;

  fd_frontend dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_fe_valid(adc_fe_valid),
      .adc_fe_xi(adc_fe_xi),
      .adc_fe_xq(adc_fe_xq),
      .adc_fe_yi(adc_fe_yi),
      .adc_fe_yq(adc_fe_yq),
      .ctrl_fe_cfg(ctrl_fe_cfg),
      .ctrl_fe_commit(ctrl_fe_commit),
      .fe_cdc_valid(fe_cdc_valid),
      .fe_cdc_block(fe_cdc_block),
      .fe_cdc_tag(fe_cdc_tag),
      .fe_ctrl_status(fe_ctrl_status),
      .fe_ctrl_marked(fe_ctrl_marked)
  );

  typedef struct {
    sample_block_t block;
    block_tag_t tag;
    fe_status_t status;
    longint cycle;
    longint time_point;
  } expected_t;

  expected_t expected_blocks[$];
  longint marked_cycles[$];
  longint cycle;
  int seed;
  int idle_percent;
  bit armed;
  longint armed_cycle;
  int blocks_out;
  int marks_seen;

  // Channel: tones per component, then skew, imbalance, crosstalk and DC per tributary
  real tone_frequency[4][TONES];
  real tone_amplitude[4][TONES];
  real tone_phase[4][TONES];
  real tributary_delay[4];
  real tributary_gain[4];
  real tributary_dc[4];
  real crosstalk[2];
  longint sample_time;

  // Statistics of the reference-aligned output over a window
  real statistic_sum[4];
  real statistic_power[4];
  real statistic_cross[2];
  real statistic_reference_cross[4];
  real statistic_reference_power[4];
  real aligned_delay;
  int statistic_count;
  bit statistic_enable;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog: %0d cycles", cycle);
      $fatal(1);
    end
  end

  // Output monitor
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (fe_cdc_valid === 1'b1) begin
        expected_t expected;
        if (expected_blocks.size() == 0) begin
          check(1'b0, "output block without an input block");
        end else begin
          expected = expected_blocks.pop_front();
          check(fe_cdc_block == expected.block, $sformatf(
                "block seq %0d bit-exact", expected.tag.seq));
          if (fe_cdc_block != expected.block) show_difference(expected.block, fe_cdc_block);
          check(fe_cdc_tag == expected.tag, $sformatf(
                "tag seq %0d commit %0b, seen seq %0d commit %0b drop %0b",
                expected.tag.seq,
                expected.tag.commit,
                fe_cdc_tag.seq,
                fe_cdc_tag.commit,
                fe_cdc_tag.drop
                ));
          check(cycle - expected.cycle == longint'(LATENCY_BLOCK), $sformatf(
                "block latency %0d, expected %0d", cycle - expected.cycle, LATENCY_BLOCK));
          check(fe_ctrl_status.valid === 1'b1 && fe_ctrl_status.power == expected.status.power,
                $sformatf(
                "power report seq %0d: expected %0d, seen valid %0b power %0d",
                expected.tag.seq,
                expected.status.power,
                fe_ctrl_status.valid,
                fe_ctrl_status.power
                ));
          if (statistic_enable) collect(fe_cdc_block, expected.time_point);
          blocks_out++;
        end
      end else begin
        check(fe_ctrl_status.valid === 1'b0, "power report only with an output block");
      end
      if (fe_ctrl_marked === 1'b1) begin
        if (marked_cycles.size() == 0) begin
          check(1'b0, "fe_ctrl_marked without a marked block");
        end else begin
          longint accepted;
          accepted = marked_cycles.pop_front();
          check(cycle - accepted == 1, $sformatf(
                "fe_ctrl_marked %0d cycles after the marked block", cycle - accepted));
          marks_seen++;
        end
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

  // Undistorted component c (XI, XQ, YI, YQ) at time t in samples
  function automatic real component(input int c, input real t);
    real value;
    value = 0.0;
    for (int k = 0; k < TONES; k++)
    value += tone_amplitude[c][k] * $cos(2.0 * PI * tone_frequency[c][k] * t + tone_phase[c][k]);
    return value;
  endfunction

  function automatic adc_t quantize(input real value);
    int level;
    level = int'($floor(value + 0.5));
    if (level > 127) level = 127;
    if (level < -128) level = -128;
    return adc_t'(level);
  endfunction

  // Tributary t at sample time n: the Q tributaries also pick up part of their I
  function automatic adc_t tributary(input int t, input longint n);
    real time_point;
    real value;
    time_point = real'(n) - tributary_delay[t];
    value = component(t, time_point);
    if (t == 1 || t == 3) value += crosstalk[t/2] * component(t - 1, time_point);
    return quantize(tributary_dc[t] + tributary_gain[t] * value);
  endfunction

  // Output statistics, and the match with the undistorted components at the common deskewed delay
  function automatic void collect(input sample_block_t block, input longint time_point);
    for (int i = 0; i < SPB; i++) begin
      real values[4];
      values[0] = real'(block.x[i].re);
      values[1] = real'(block.x[i].im);
      values[2] = real'(block.y[i].re);
      values[3] = real'(block.y[i].im);
      for (int c = 0; c < 4; c++) begin
        real reference;
        reference = component(c, real'(time_point + longint'(i)) - aligned_delay);
        statistic_sum[c] += values[c];
        statistic_power[c] += values[c] * values[c];
        statistic_reference_cross[c] += values[c] * reference;
        statistic_reference_power[c] += reference * reference;
      end
      statistic_cross[0] += values[0] * values[1];
      statistic_cross[1] += values[2] * values[3];
    end
    statistic_count += SPB;
  endfunction

  // Stimulus
  task automatic idle_cycle();
    @(negedge clk);
    adc_fe_valid = 1'b0;
    adc_fe_xi = 'x;
    ctrl_fe_commit = 1'b0;
  endtask

  task automatic random_idle();
    if (int'($urandom_range(99)) < idle_percent) begin
      int length;
      length = ($urandom_range(15) == 0) ? int'($urandom_range(30, 1)) : 1;
      repeat (length) idle_cycle();
    end
  endtask

  task automatic send_block();
    expected_t expected;
    bit [31:0] out_tag;
    bit marked;
    adc_vec_t xi;
    adc_vec_t xq;
    adc_vec_t yi;
    adc_vec_t yq;
    for (int i = 0; i < SPB; i++) begin
      xi[i] = tributary(0, sample_time + longint'(i));
      xq[i] = tributary(1, sample_time + longint'(i));
      yi[i] = tributary(2, sample_time + longint'(i));
      yq[i] = tributary(3, sample_time + longint'(i));
    end
    expected.time_point = sample_time;
    sample_time += longint'(SPB);
    @(negedge clk);
    ctrl_fe_commit = 1'b0;
    adc_fe_valid = 1'b1;
    adc_fe_xi = xi;
    adc_fe_xq = xq;
    adc_fe_yi = yi;
    adc_fe_yq = yq;
    marked = armed && cycle > armed_cycle;
    if (marked) begin
      armed = 1'b0;
      marked_cycles.push_back(cycle);
    end
    fd_dpi_fe_block(ctrl_fe_cfg, xi, xq, yi, yq, int'(marked), expected.block, out_tag,
                    expected.status);
    expected.tag   = block_tag_t'(out_tag[$bits(block_tag_t)-1:0]);
    expected.cycle = cycle;
    expected_blocks.push_back(expected);
  endtask

  task automatic traffic(input int blocks);
    repeat (blocks) begin
      random_idle();
      send_block();
    end
  endtask

  // Control's commit pulse, optionally in the cycle of a block (that block is not marked)
  task automatic commit(input fe_cfg_t cfg, input bit with_block);
    // The active configuration changes some blocks ahead of the pulse, as after a bank fill
    ctrl_fe_cfg = cfg;
    traffic(int'($urandom_range(20)));
    if (with_block) begin
      random_idle();
      send_block();
      ctrl_fe_cfg = cfg;
      ctrl_fe_commit = 1'b1;
      armed = 1'b1;
      armed_cycle = cycle;
    end else begin
      @(negedge clk);
      adc_fe_valid = 1'b0;
      ctrl_fe_cfg = cfg;
      ctrl_fe_commit = 1'b1;
      armed = 1'b1;
      armed_cycle = cycle;
    end
  endtask

  task automatic apply_reset(input int length);
    @(negedge clk);
    rst_n = 1'b0;
    adc_fe_valid = 1'b0;
    ctrl_fe_commit = 1'b0;
    armed = 1'b0;
    expected_blocks.delete();
    marked_cycles.delete();
    repeat (length) @(negedge clk);
    fd_dpi_fe_reset(ctrl_fe_cfg);
    rst_n = 1'b1;
  endtask

  task automatic drain();
    int wait_cycles;
    wait_cycles = 0;
    while (expected_blocks.size() != 0 && wait_cycles < 4 * LATENCY_BLOCK) begin
      idle_cycle();
      wait_cycles++;
    end
    check(expected_blocks.size() == 0, $sformatf(
          "%0d blocks missing at drain", expected_blocks.size()));
  endtask

  function automatic void statistics_clear();
    for (int c = 0; c < 4; c++) begin
      statistic_sum[c] = 0.0;
      statistic_power[c] = 0.0;
      statistic_reference_cross[c] = 0.0;
      statistic_reference_power[c] = 0.0;
    end
    statistic_cross[0] = 0.0;
    statistic_cross[1] = 0.0;
    statistic_count = 0;
  endfunction

  // Converged output: no DC, nominal power, I and Q uncorrelated
  function automatic void statistics_check(input string name);
    for (int c = 0; c < 4; c++) begin
      real mean;
      real rms;
      real match;
      mean = statistic_sum[c] / real'(statistic_count);
      rms = $sqrt(statistic_power[c] / real'(statistic_count));
      match = statistic_reference_cross[c] /
          $sqrt(statistic_power[c] * statistic_reference_power[c]);
      $display("%s: tributary %0d mean %0.2f RMS %0.1f, match with the aligned input %0.4f", name,
               c, mean, rms, match);
      check(match > 0.98, $sformatf(
            "%s: tributary %0d deskewed onto the common delay (match %f)", name, c, match));
      check(mean < 8.0 && mean > -8.0, $sformatf("%s: tributary %0d mean %f", name, c, mean));
      check(rms > 490.0 && rms < 535.0, $sformatf(
            "%s: tributary %0d RMS %f, target 512", name, c, rms));
    end
    for (int p = 0; p < 2; p++) begin
      real correlation;
      correlation = statistic_cross[p] / $sqrt(statistic_power[2*p] * statistic_power[2*p+1]);
      $display("%s: polarization %0d I-Q correlation %0.4f", name, p, correlation);
      check(correlation < 0.03 && correlation > -0.03, $sformatf(
            "%s: polarization %0d I-Q correlation %f", name, p, correlation));
    end
  endfunction

  function automatic void channel_random();
    for (int c = 0; c < 4; c++) begin
      for (int k = 0; k < TONES; k++) begin
        tone_frequency[c][k] = (real'($urandom_range(1000)) + 50.0) / 8000.0;
        tone_amplitude[c][k] = 1.0;
        tone_phase[c][k] = 2.0 * PI * real'($urandom_range(1000)) / 1000.0;
      end
    end
  endfunction

  initial begin
    fe_cfg_t cfg;
    int skew_sixty_fourths[4];
    int largest;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    idle_percent = 20;
    sample_time = 0;
    armed = 1'b0;
    statistic_enable = 1'b0;
    rst_n = 1'b0;
    adc_fe_valid = 1'b0;
    ctrl_fe_commit = 1'b0;
    ctrl_fe_cfg = '0;
    check_layout();

    // Skewed, offset, unbalanced input with I-Q crosstalk
    channel_random();
    for (int t = 0; t < 4; t++) begin
      skew_sixty_fourths[t] = int'($urandom_range(4 * 64 - 1));
      tributary_delay[t] = real'(skew_sixty_fourths[t]) / 64.0;
    end
    tributary_gain = '{22.0, 28.0, 14.0, 19.0};
    tributary_dc = '{6.5, -9.25, -3.0, 11.0};
    crosstalk = '{0.25, -0.2};

    // Deskew so that every tributary carries the same total delay
    largest = 0;
    foreach (skew_sixty_fourths[t]) begin
      if (skew_sixty_fourths[t] > largest) largest = skew_sixty_fourths[t];
    end
    aligned_delay = 1.0 + real'(largest) / 64.0;
    cfg = '0;
    for (int t = 0; t < 4; t++) begin
      int compensation;
      compensation = largest - skew_sixty_fourths[t];
      cfg.skew_int[t] = 3'(compensation / 64);
      cfg.skew_frac[t] = 6'(compensation % 64);
    end
    cfg.dc_enable = 1'b1;
    cfg.gain_enable = 1'b1;
    cfg.orth_enable = 1'b1;
    cfg.dc_shift = 4'd4;
    cfg.gain_shift = 4'd6;
    cfg.orth_shift = 4'd4;
    cfg.power_target = 24'd262144;
    ctrl_fe_cfg = cfg;
    apply_reset(4);

    // Loops converge from the reset state
    traffic(1500);
    statistics_clear();
    statistic_enable = 1'b1;
    traffic(300);
    drain();
    statistic_enable = 1'b0;
    statistics_check("converged");

    // Commits: one in the cycle of a block, one alone, then the integer skew range 5 to 7
    cfg.dc_shift = 4'd5;
    commit(cfg, 1'b1);
    traffic(40);
    cfg.orth_enable = 1'b0;
    cfg.gain_shift  = 4'd7;
    commit(cfg, 1'b0);
    traffic(40);
    cfg.skew_int  = '{3'd7, 3'd5, 3'd6, 3'd0};
    cfg.skew_frac = '{6'd63, 6'd32, 6'd1, 6'd17};
    commit(cfg, 1'b0);
    idle_cycle();
    traffic(40);

    // Reset in mid-traffic, then the loops converge again
    traffic(5);
    apply_reset(3);
    cfg.skew_int = '{3'd0, 3'd0, 3'd0, 3'd0};
    cfg.skew_frac = '{6'd0, 6'd0, 6'd0, 6'd0};
    cfg.orth_enable = 1'b1;
    for (int t = 0; t < 4; t++) begin
      int compensation;
      compensation = largest - skew_sixty_fourths[t];
      cfg.skew_int[t] = 3'(compensation / 64);
      cfg.skew_frac[t] = 6'(compensation % 64);
    end
    commit(cfg, 1'b0);
    idle_percent = 40;
    traffic(1500);
    statistics_clear();
    statistic_enable = 1'b1;
    traffic(300);
    drain();
    statistic_enable = 1'b0;
    statistics_check("after reset");

    // Loops disabled hold their state
    cfg.dc_enable   = 1'b0;
    cfg.gain_enable = 1'b0;
    cfg.orth_enable = 1'b0;
    commit(cfg, 1'b1);
    traffic(100);
    drain();

    check(marks_seen == 5, $sformatf("%0d marked blocks seen, expected 5", marks_seen));
    check(blocks_out > 3000, $sformatf("%0d blocks compared", blocks_out));
    finish_report();
  end
endmodule
