// Front end through the ADC ports and the FE registers, included in tb_top

  localparam int FRONT_LATENCY = 9;
  localparam int FRONT_TONES = 3;
  localparam real FRONT_PI = 3.14159265358979323846;
  localparam logic [11:0] REG_FE_SKEW_INT = 12'h104;
  localparam logic [11:0] REG_FE_SKEW_FRAC = 12'h108;
  localparam logic [11:0] REG_FE_POWER_TARGET = 12'h10C;

  typedef struct {
    int skew_int[4];
    int skew_frac[4];
    bit dc_enable;
    bit gain_enable;
    bit orth_enable;
    int dc_shift;
    int gain_shift;
    int orth_shift;
    int power_target;
  } front_cfg_t;

  // Channel: tones per component, then skew, imbalance, crosstalk and DC per tributary
  real front_tone_frequency[4][FRONT_TONES];
  real front_tone_amplitude[4][FRONT_TONES];
  real front_tone_phase[4][FRONT_TONES];
  real front_delay[4];
  real front_gain[4];
  real front_dc[4];
  real front_crosstalk[2];
  longint front_sample_time;

  // Traffic thread
  bit front_run;
  int front_idle_percent;
  int front_idle_left;
  longint front_blocks_sent;

  // What the front end must give for each accepted block, in order
  typedef struct {
    longint accept_cycle;
    longint time_point;
    longint power;
  } front_sent_t;
  front_sent_t front_sent_queue[$];
  longint front_pulse_cycle;
  longint front_marked_expected[$];
  longint front_marked_seen_cycle[$];
  int front_marks_seen;
  int front_commits;
  int front_marks_tagged;
  int front_blocks_out;
  longint front_last_power;

  // Output statistics against the undistorted input at the common deskewed delay
  real front_sum[4];
  real front_power[4];
  real front_cross[2];
  real front_reference_cross[4];
  real front_reference_power[4];
  real front_aligned_delay;
  int front_count;
  bit front_statistics;

  function automatic real front_component(input int c, input real t);
    real value;
    value = 0.0;
    for (int k = 0; k < FRONT_TONES; k++)
      value += front_tone_amplitude[c][k] *
          $cos(2.0 * FRONT_PI * front_tone_frequency[c][k] * t + front_tone_phase[c][k]);
    return value;
  endfunction

  function automatic adc_t front_quantize(input real value);
    int level;
    level = int'($floor(value + 0.5));
    if (level > 127) level = 127;
    if (level < -128) level = -128;
    return adc_t'(level);
  endfunction

  // Tributary t at sample n: the Q tributaries also pick up part of their I
  function automatic adc_t front_tributary(input int t, input longint n);
    real time_point;
    real value;
    time_point = real'(n) - front_delay[t];
    value = front_component(t, time_point);
    if (t == 1 || t == 3) value += front_crosstalk[t/2] * front_component(t - 1, time_point);
    return front_quantize(front_dc[t] + front_gain[t] * value);
  endfunction

  // Traffic with random idles, now and then a burst of up to 30
  always @(negedge clk) begin
    bit send;
    if (dut.u_frontend.ctrl_fe_commit === 1'b1) begin
      front_pulse_cycle = cycle;
      front_marked_expected.push_back(-1);
    end
    #1ps;
    send = 1'b0;
    if (front_run) begin
      if (front_idle_left > 0) begin
        front_idle_left--;
      end else if (int'($urandom_range(99)) < front_idle_percent) begin
        front_idle_left = ($urandom_range(15) == 0) ? int'($urandom_range(30, 1)) - 1 : 0;
      end else begin
        send = 1'b1;
      end
    end
    if (front_run && !send) begin
      adc_valid = 1'b0;
    end else if (send) begin
      adc_block_t block;
      front_sent_t sent;
      sent.power = 0;
      for (int i = 0; i < SPB; i++) begin
        block.xi[i] = front_tributary(0, front_sample_time + longint'(i));
        block.xq[i] = front_tributary(1, front_sample_time + longint'(i));
        block.yi[i] = front_tributary(2, front_sample_time + longint'(i));
        block.yq[i] = front_tributary(3, front_sample_time + longint'(i));
        sent.power += longint'(block.xi[i]) ** 2 + longint'(block.xq[i]) ** 2 +
            longint'(block.yi[i]) ** 2 + longint'(block.yq[i]) ** 2;
      end
      sent.accept_cycle = cycle;
      sent.time_point = front_sample_time;
      front_sample_time += longint'(SPB);
      adc_valid = 1'b1;
      adc_xi = block.xi;
      adc_xq = block.xq;
      adc_yi = block.yi;
      adc_yq = block.yq;
      front_blocks_sent++;
      // The first block accepted after the cycle of a commit pulse is the marked one
      if (front_marked_expected.size() > 0 && front_marked_expected[$] < 0 &&
          cycle > front_pulse_cycle)
        front_marked_expected[$] = cycle;
      if (adc_accepting) begin
        adc_queue.push_back(block);
        adc_accept_cycle.push_back(cycle);
        front_sent_queue.push_back(sent);
      end
    end
  end

  // Latency, power report, marker and statistics of every front end output
  always @(negedge clk) begin
    if (front_run || front_sent_queue.size() > 0) begin
      if (rst_n === 1'b1 && dut.fe_cdc_valid === 1'b1) begin
        if (front_sent_queue.size() == 0) begin
          check(1'b0, "front end output with no accepted block");
        end else begin
          front_sent_t sent;
          sample_block_t block;
          sent  = front_sent_queue.pop_front();
          block = dut.fe_cdc_block;
          check(cycle - sent.accept_cycle == longint'(FRONT_LATENCY), $sformatf(
                "front end latency %0d, expected %0d", cycle - sent.accept_cycle, FRONT_LATENCY));
          check(dut.u_frontend.fe_ctrl_status.valid === 1'b1 && longint'(dut.u_frontend.fe_ctrl_status.power) ==
                sent.power, $sformatf(
                "power report: valid %0b power %0d, the block gives %0d",
                dut.u_frontend.fe_ctrl_status.valid,
                dut.u_frontend.fe_ctrl_status.power,
                sent.power
                ));
          front_last_power = sent.power;
          if (dut.fe_cdc_tag.commit === 1'b1) begin
            front_marks_tagged++;
            if (front_marked_seen_cycle.size() == 0) begin
              check(1'b0, "marked block without fe_ctrl_marked");
            end else begin
              check(front_marked_seen_cycle.pop_front() == sent.accept_cycle + 1,
                    "fe_ctrl_marked one cycle after the marked block");
            end
            if (front_marked_expected.size() == 0) begin
              check(1'b0, "marked block without a commit pulse");
            end else begin
              check(front_marked_expected.pop_front() == sent.accept_cycle, $sformatf(
                    "marked block accepted at cycle %0d is not the first after the pulse",
                    sent.accept_cycle));
            end
          end
          if (front_statistics) front_collect(block, sent.time_point);
          front_blocks_out++;
        end
      end else if (rst_n === 1'b1) begin
        check(dut.u_frontend.fe_ctrl_status.valid !== 1'b1, "power report only with an output block");
      end
      if (rst_n === 1'b1 && dut.u_frontend.fe_ctrl_marked === 1'b1) begin
        front_marked_seen_cycle.push_back(cycle);
        front_marks_seen++;
      end
    end
  end

  function automatic void front_collect(input sample_block_t block, input longint time_point);
    for (int i = 0; i < SPB; i++) begin
      real values[4];
      values[0] = real'(block.x[i].re);
      values[1] = real'(block.x[i].im);
      values[2] = real'(block.y[i].re);
      values[3] = real'(block.y[i].im);
      for (int c = 0; c < 4; c++) begin
        real reference;
        reference = front_component(c, real'(time_point + longint'(i)) - front_aligned_delay);
        front_sum[c] += values[c];
        front_power[c] += values[c] * values[c];
        front_reference_cross[c] += values[c] * reference;
        front_reference_power[c] += reference * reference;
      end
      front_cross[0] += values[0] * values[1];
      front_cross[1] += values[2] * values[3];
    end
    front_count += SPB;
  endfunction

  function automatic void front_statistics_clear();
    for (int c = 0; c < 4; c++) begin
      front_sum[c] = 0.0;
      front_power[c] = 0.0;
      front_reference_cross[c] = 0.0;
      front_reference_power[c] = 0.0;
    end
    front_cross[0] = 0.0;
    front_cross[1] = 0.0;
    front_count = 0;
  endfunction

  // Converged output: no DC, nominal power, I and Q uncorrelated, every tributary deskewed
  function automatic void front_statistics_check(input string name);
    check(front_count > 0, $sformatf("%s: front end statistics collected", name));
    if (front_count == 0) return;
    for (int c = 0; c < 4; c++) begin
      real mean;
      real rms;
      real match;
      mean = front_sum[c] / real'(front_count);
      rms = $sqrt(front_power[c] / real'(front_count));
      match = front_reference_cross[c] / $sqrt(front_power[c] * front_reference_power[c]);
      $display("%s: tributary %0d mean %0.2f RMS %0.1f, match with the aligned input %0.4f",
               name, c, mean, rms, match);
      check(match > 0.98, $sformatf(
            "%s: tributary %0d deskewed onto the common delay (match %f)", name, c, match));
      check(mean < 8.0 && mean > -8.0, $sformatf("%s: tributary %0d mean %f", name, c, mean));
      check(rms > 490.0 && rms < 535.0, $sformatf(
            "%s: tributary %0d RMS %f, target 512", name, c, rms));
    end
    for (int p = 0; p < 2; p++) begin
      real correlation;
      correlation = front_cross[p] / $sqrt(front_power[2*p] * front_power[2*p+1]);
      $display("%s: polarization %0d I-Q correlation %0.4f", name, p, correlation);
      check(correlation < 0.03 && correlation > -0.03, $sformatf(
            "%s: polarization %0d I-Q correlation %f", name, p, correlation));
    end
  endfunction

  task automatic front_wait_blocks(input longint count);
    longint target;
    target = front_blocks_sent + count;
    while (front_blocks_sent < target) @(negedge clk);
  endtask

  // Shadow writes of the FE registers
  task automatic front_write(input front_cfg_t cfg);
    logic [31:0] skew_int;
    logic [31:0] skew_frac;
    skew_int  = '0;
    skew_frac = '0;
    for (int t = 0; t < 4; t++) begin
      skew_int[8*t+:3]  = 3'(cfg.skew_int[t]);
      skew_frac[8*t+:6] = 6'(cfg.skew_frac[t]);
    end
    apb_write(REG_FE_CONTROL, {12'h0, 4'(cfg.orth_shift), 4'(cfg.gain_shift), 4'(cfg.dc_shift),
                               5'h0, cfg.orth_enable, cfg.gain_enable, cfg.dc_enable});
    apb_write(REG_FE_SKEW_INT, skew_int);
    apb_write(REG_FE_SKEW_FRAC, skew_frac);
    apb_write(REG_FE_POWER_TARGET, 32'(cfg.power_target));
  endtask

  // Commit with a block in the cycle of the pulse, or with the input stopped until it has passed
  task automatic front_commit(input front_cfg_t cfg, input bit in_traffic);
    longint go_cycle;
    int idle_percent;
    bit reached;
    logic [31:0] data;
    front_write(cfg);
    front_commits++;
    // The traffic keeps running until any automatic commit is done, it needs a block to mark
    wait_status_bit(ST_BUSY, 1'b0, 4000, reached);
    check(reached, "automatic commit finishes");
    idle_percent = front_idle_percent;
    if (in_traffic) begin
      front_idle_percent = 0;
      front_idle_left = 0;
    end else begin
      front_run = 1'b0;
    end
    commit_when_idle(go_cycle);
    while (front_marked_expected.size() == 0 || front_pulse_cycle <= go_cycle) @(negedge clk);
    if (!in_traffic) repeat (int'($urandom_range(6))) @(negedge clk);
    front_run = 1'b1;
    front_idle_percent = idle_percent;
    reached = 1'b0;
    for (int i = 0; i < 1500 && !reached; i++) begin
      apb_read(REG_STATUS, data);
      reached = !data[ST_BUSY];
      repeat (8) @(negedge clk);
    end
    check(reached, $sformatf("front end commit %s finishes", in_traffic ? "in traffic" : "alone"));
    $display("front end: commit %s at cycle %0d done", in_traffic ? "in traffic" : "alone",
             go_cycle);
  endtask

  task automatic front_restart(input int reset_cycles);
    front_run = 1'b0;
    reset_slice(reset_cycles);
    front_commits++;
    front_sent_queue.delete();
    front_marked_expected.delete();
    front_marked_seen_cycle.delete();
    front_pulse_cycle = cycle;
    repeat (8) @(negedge clk);
    adc_accepting = 1'b1;
    front_run = 1'b1;
  endtask

  // Loops converging on a skewed, offset, unbalanced input with crosstalk, commits in traffic
  // and alone, the integer skew range 5 to 7, a reset in traffic and the loops held
  task automatic test_frontend();
    front_cfg_t cfg;
    int skew_sixty_fourths[4];
    int largest;
    logic [31:0] data;
    bit reached;
    front_blocks_sent = 0;
    front_blocks_out = 0;
    front_marks_seen = 0;
    front_marks_tagged = 0;
    front_commits = 0;
    front_sample_time = 0;
    front_idle_percent = 20;
    front_idle_left = 0;
    front_statistics = 1'b0;
    front_pulse_cycle = cycle;
    model_on = 1'b1;
    watchdog_limit = cycle + 64'd150000;

    // Skewed, offset, unbalanced input with I-Q crosstalk
    for (int c = 0; c < 4; c++) begin
      for (int k = 0; k < FRONT_TONES; k++) begin
        front_tone_frequency[c][k] = (real'($urandom_range(1000)) + 50.0) / 8000.0;
        front_tone_amplitude[c][k] = 1.0;
        front_tone_phase[c][k] = 2.0 * FRONT_PI * real'($urandom_range(1000)) / 1000.0;
      end
    end
    for (int t = 0; t < 4; t++) begin
      skew_sixty_fourths[t] = int'($urandom_range(4 * 64 - 1));
      front_delay[t] = real'(skew_sixty_fourths[t]) / 64.0;
    end
    front_gain = '{22.0, 28.0, 14.0, 19.0};
    front_dc = '{6.5, -9.25, -3.0, 11.0};
    front_crosstalk = '{0.25, -0.2};

    // Deskew so that every tributary carries the same total delay
    largest = 0;
    foreach (skew_sixty_fourths[t]) begin
      if (skew_sixty_fourths[t] > largest) largest = skew_sixty_fourths[t];
    end
    front_aligned_delay = 1.0 + real'(largest) / 64.0;
    for (int t = 0; t < 4; t++) begin
      cfg.skew_int[t]  = (largest - skew_sixty_fourths[t]) / 64;
      cfg.skew_frac[t] = (largest - skew_sixty_fourths[t]) % 64;
    end
    cfg.dc_enable = 1'b1;
    cfg.gain_enable = 1'b1;
    cfg.orth_enable = 1'b1;
    cfg.dc_shift = 4;
    cfg.gain_shift = 6;
    cfg.orth_shift = 4;
    cfg.power_target = 262144;
    front_restart(4);
    front_commit(cfg, 1'b1);

    // Loops converge
    front_wait_blocks(1500);
    front_statistics_clear();
    front_statistics = 1'b1;
    front_wait_blocks(300);
    front_statistics = 1'b0;
    front_statistics_check("converged");

    // Commits in traffic and alone, then the integer skew range 5 to 7
    cfg.dc_shift = 5;
    front_commit(cfg, 1'b1);
    front_wait_blocks(40);
    cfg.orth_enable = 1'b0;
    cfg.gain_shift  = 7;
    front_commit(cfg, 1'b0);
    front_wait_blocks(40);
    cfg.skew_int  = '{7, 5, 6, 0};
    cfg.skew_frac = '{63, 32, 1, 17};
    front_commit(cfg, 1'b0);
    front_wait_blocks(45);

    // Reset in traffic, then the loops converge again with more idles
    front_restart(3);
    for (int t = 0; t < 4; t++) begin
      cfg.skew_int[t]  = (largest - skew_sixty_fourths[t]) / 64;
      cfg.skew_frac[t] = (largest - skew_sixty_fourths[t]) % 64;
    end
    cfg.orth_enable = 1'b1;
    front_idle_percent = 40;
    front_commit(cfg, 1'b0);
    front_wait_blocks(1500);
    front_statistics_clear();
    front_statistics = 1'b1;
    front_wait_blocks(300);
    front_statistics = 1'b0;
    front_statistics_check("after reset");

    // Loops disabled hold their state
    cfg.dc_enable   = 1'b0;
    cfg.gain_enable = 1'b0;
    cfg.orth_enable = 1'b0;
    front_commit(cfg, 1'b1);
    front_wait_blocks(100);
    front_run = 1'b0;
    apb_idle(4 * FRONT_LATENCY);
    check(front_sent_queue.size() == 0, $sformatf(
          "%0d front end blocks missing at the end", front_sent_queue.size()));
    apb_read(REG_FE_POWER, data);
    check(longint'(data) == front_last_power, $sformatf(
          "FE_POWER 0x%08x, the last block gives 0x%08x", data, front_last_power));

    // Every commit, the automatic one after each reset included, marks exactly one block
    check(front_marks_seen == front_commits && front_marks_tagged == front_commits, $sformatf(
          "%0d fe_ctrl_marked pulses and %0d marked blocks, expected %0d",
          front_marks_seen,
          front_marks_tagged,
          front_commits
          ));
    check(front_blocks_out > 3000, $sformatf("%0d front end blocks compared", front_blocks_out));
    apb_idle(400);
  endtask
