// Timing recovery unit test against the reference model
module tb_timing;
  import fd_pkg::*;
  import fd_model_dpi_pkg::*;

  localparam int LATENCY_BLOCK = 17;
  localparam int CENTROID_DELAY_MIN = 17;
  localparam int CENTROID_DELAY_MAX = 50;
  localparam real PI = 3.14159265358979323846;
  localparam real TONE_AMPLITUDE = 4194304.0;
  // The unit adds this to its proportional shifts and twice this to its integral shifts, so the
  // words below subtract it to keep the loop bandwidths the test was written for
  localparam int GAIN_SCALE = (LANES >= 128) ? 0 : 7 - $clog2(LANES);
  localparam int AVERAGE_SHIFT = GAIN_SCALE;

  // Model counters
  localparam int COUNT_DROPS = 0;
  localparam int COUNT_INSERTS = 1;
  localparam int COUNT_SKIPS = 2;
  localparam int COUNT_MARKER_MOVES = 3;
  localparam int COUNT_STEPS_UP = 4;
  localparam int COUNT_STEPS_DOWN = 5;
  localparam int COUNT_ACCUMULATOR = 6;
  localparam int COUNT_INTEGRATOR = 7;
  localparam int COUNT_HELD = 8;
  localparam int COUNT_MARKER_PENDING = 10;
  localparam int COUNT_BLOCKS_IN = 14;
  localparam int COUNT_CENTRE_UP = 16;
  localparam int COUNT_CENTRE_DOWN = 17;
  localparam int COUNT_CENTRE_REPEATS = 18;
  localparam int COUNT_CENTRE_REMOVALS = 19;
  localparam int COUNT_CENTRE_HELD = 20;
  localparam int COUNT_CENTRE_WAITS = 21;
  localparam int COUNT_CENTRE_HOLD = 22;

  // Tone patterns
  localparam int TONE_FIXED = 0;
  localparam int TONE_DRIFT = 1;
  localparam int TONE_RANDOM = 2;
  localparam int TONE_WEAK = 3;
  localparam int TONE_DGD = 4;
  localparam int TONE_LEAD = 5;

  localparam longint WATCHDOG_CYCLES = 4000000;

  `include "fd_tb_clock.svh"

  logic cdc_tr_valid;
  sample_block_t cdc_tr_block;
  block_tag_t cdc_tr_tag;
  tone_fb_t cdc_tr_tone;
  centroid_fb_t eq_tr_centroid;
  tr_cfg_t ctrl_tr_cfg;
  logic tr_eq_valid;
  sample_block_t tr_eq_block;
  block_tag_t tr_eq_tag;
  centre_shift_t tr_eq_centre;
  tr_status_t tr_ctrl_status;

  fd_timing dut (
      .clk(clk),
      .rst_n(rst_n),
      .cdc_tr_valid(cdc_tr_valid),
      .cdc_tr_block(cdc_tr_block),
      .cdc_tr_tag(cdc_tr_tag),
      .cdc_tr_tone(cdc_tr_tone),
      .eq_tr_centroid(eq_tr_centroid),
      .ctrl_tr_cfg(ctrl_tr_cfg),
      .tr_eq_valid(tr_eq_valid),
      .tr_eq_block(tr_eq_block),
      .tr_eq_tag(tr_eq_tag),
      .tr_eq_centre(tr_eq_centre),
      .tr_ctrl_status(tr_ctrl_status)
  );

  typedef struct {
    sample_block_t block;
    block_tag_t tag;
    centre_shift_t centre;
    longint cycle;
    bit insert;
  } expected_t;

  typedef struct {
    centroid_fb_t centroid;
    longint earliest;
  } pending_centroid_t;

  expected_t expected_blocks[$];
  pending_centroid_t pending_centroids[$];
  int seed;
  longint blocks_in;
  int seq_in;
  int blocks_out;
  int inserts_out;
  int overflow_pulses;
  int centre_steps_seen;
  bit overflow_previous;
  bit tone_sent;
  tone_fb_t tone_next;

  // Stimulus settings
  int tone_pattern;
  real tone_delay;
  real tone_drift;
  real tone_ramp;
  real tone_alpha;
  real tone_beta;
  real tone_gamma;
  real tone_lead;
  real lead_re;
  real lead_im;
  real dgd_theta;
  real dgd_phi;
  real dgd_symbols;
  real dgd_trace_worst;
  real dgd_determinant_least;
  int centroid_pattern;
  int centroid_constant;
  real signal_frequency;
  real signal_amplitude;
  longint signal_time;
  bit signal_check;
  real signal_delay;
  real signal_worst;
  int signal_worst_seq;
  int signal_from;
  int signal_checked;

  // Optional trace of the status integrator
  int trace;
  initial if (!$value$plusargs("trace=%d", trace)) trace = 0;
  always @(negedge clk) begin
    if (trace != 0 && rst_n === 1'b1)
      $display("tr rtl cycle %0d clock_offset %0d", cycle, tr_ctrl_status.clock_offset);
  end

  // Output monitor
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (tr_eq_valid === 1'b1) begin
        expected_t expected;
        if (expected_blocks.size() == 0) begin
          check(1'b0, "output block without an emit in the model");
        end else begin
          expected = expected_blocks.pop_front();
          check(tr_eq_block == expected.block, $sformatf("block seq %0d bit-exact", expected.tag.seq
                ));
          if (tr_eq_block != expected.block) show_difference(expected.block, tr_eq_block);
          check(tr_eq_tag == expected.tag, $sformatf(
                "tag seq %0d commit %0b drop %0b, seen seq %0d commit %0b drop %0b",
                expected.tag.seq,
                expected.tag.commit,
                expected.tag.drop,
                tr_eq_tag.seq,
                tr_eq_tag.commit,
                tr_eq_tag.drop
                ));
          check(tr_eq_centre == expected.centre, $sformatf(
                "centre step of seq %0d: expected %0d, seen %0d, pair bit-exact",
                expected.tag.seq,
                expected.centre.step,
                tr_eq_centre.step
                ));
          if (tr_eq_centre.step != 0) centre_steps_seen++;
          if (expected.insert) begin
            check(cycle - expected.cycle == longint'(LATENCY_BLOCK), $sformatf(
                  "insert latency %0d, expected %0d", cycle - expected.cycle, LATENCY_BLOCK));
            inserts_out++;
          end else begin
            check(cycle - expected.cycle == longint'(LATENCY_BLOCK), $sformatf(
                  "block latency %0d, expected %0d", cycle - expected.cycle, LATENCY_BLOCK));
          end
          if (signal_check) check_signal(tr_eq_block, expected.tag.seq);
          schedule_centroid(expected.tag.seq);
          blocks_out++;
        end
      end
      if (tr_ctrl_status.overflow === 1'b1) begin
        overflow_pulses++;
        check(!overflow_previous, "overflow is high for one cycle");
      end
      overflow_previous = tr_ctrl_status.overflow === 1'b1;
    end else begin
      overflow_previous = 1'b0;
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

  // The settled output carries the input tone delayed by 1 + 2A samples
  function automatic void check_signal(input sample_block_t block, input int seq);
    if (seq < signal_from) return;
    for (int i = 0; i < SPB; i++) begin
      real t;
      real expected_re;
      real expected_im;
      real error;
      t = real'(seq * SPB + i) - 1.0 - signal_delay;
      expected_re = signal_amplitude * $cos(2.0 * PI * signal_frequency * t);
      expected_im = signal_amplitude * $sin(2.0 * PI * signal_frequency * t);
      error = (real'(block.x[i].re) - expected_re) ** 2 + (real'(block.x[i].im) - expected_im) ** 2;
      if (error > signal_worst) begin
        signal_worst = error;
        signal_worst_seq = seq;
      end
    end
    signal_checked++;
  endfunction

  // Centroid of output block seq, as the equalizer would return it
  function automatic void schedule_centroid(input int seq);
    pending_centroid_t pending;
    pending.centroid.valid = 1'b1;
    pending.centroid.seq   = SEQ_W'(seq);
    case (centroid_pattern)
      0: pending.centroid.offset = '0;
      1: pending.centroid.offset = 8'(centroid_constant);
      default: pending.centroid.offset = 8'(int'($urandom_range(224)) - 112);
    endcase
    pending.earliest = cycle + longint'($urandom_range(CENTROID_DELAY_MAX, CENTROID_DELAY_MIN));
    pending_centroids.push_back(pending);
  endfunction

  // Tone sums of block n: a unitary mix times the sampling phase, determinant exp(j 4 pi tau)
  function automatic tone_fb_t tone_for(input longint n, input int seq);
    tone_fb_t tone;
    real tau;
    real angle;
    real p_re;
    real p_im;
    real q_re;
    real q_im;
    tone.valid = 1'b1;
    tone.seq   = SEQ_W'(seq);
    // Full-range sums, and weak ones whose determinant can be exactly zero
    if (tone_pattern == TONE_RANDOM) begin
      tone.xx.re = $urandom();
      tone.xx.im = $urandom();
      tone.xy.re = $urandom() >>> $urandom_range(3);
      tone.xy.im = $urandom() >>> $urandom_range(3);
      tone.yx.re = $urandom() >>> $urandom_range(3);
      tone.yx.im = $urandom() >>> $urandom_range(3);
      tone.yy.re = $urandom();
      tone.yy.im = $urandom();
      return tone;
    end
    if (tone_pattern == TONE_WEAK) begin
      if ($urandom_range(3) == 0) begin
        tone.xx = '0;
        tone.xy = '0;
        tone.yx = '0;
        tone.yy = '0;
        return tone;
      end
      tone.xx.re = $urandom() >> $urandom_range(31);
      tone.xx.im = $urandom() >> $urandom_range(31);
      tone.xy.re = $urandom() >> $urandom_range(31);
      tone.xy.im = $urandom() >> $urandom_range(31);
      tone.yx.re = $urandom() >> $urandom_range(31);
      tone.yx.im = $urandom() >> $urandom_range(31);
      tone.yy.re = $urandom() >> $urandom_range(31);
      tone.yy.im = $urandom() >> $urandom_range(31);
      return tone;
    end
    tau = tone_delay;
    if (tone_pattern == TONE_LEAD) return lead_tone(seq);
    if (tone_pattern == TONE_DRIFT) begin
      // The drift rate rises linearly over tone_ramp blocks, then holds
      if (real'(n) < tone_ramp) tau += tone_drift * real'(n) * real'(n) / (2.0 * tone_ramp);
      else tau += tone_drift * (real'(n) - tone_ramp / 2.0);
    end
    angle = 2.0 * PI * tau;
    if (tone_pattern == TONE_DGD) return dgd_tone(seq, angle);
    p_re = $cos(tone_alpha) * $cos(tone_beta);
    p_im = $cos(tone_alpha) * $sin(tone_beta);
    q_re = $sin(tone_alpha) * $cos(tone_gamma);
    q_im = $sin(tone_alpha) * $sin(tone_gamma);
    // [[p, q], [-q*, p*]] rotated by the sampling phase
    tone.xx = scaled(p_re, p_im, angle);
    tone.xy = scaled(q_re, q_im, angle);
    tone.yx = scaled(-q_re, q_im, angle);
    tone.yy = scaled(p_re, -p_im, angle);
    return tone;
  endfunction

  // Tone that stays tone_lead symbols ahead of the loop's next reference after the average.
  // The average is a leaky sum of the tones, so the tone's own angle is chosen to put the new sum
  // on the target angle, and the target moves with the loop. The reference of the next block is
  // the model's accumulator plus one integrator step, and the proportional part left out of that
  // is well inside the margin of tone_lead to a quarter symbol.
  function automatic tone_fb_t lead_tone(input int seq);
    tone_fb_t tone;
    real decay;
    real reference;
    real target;
    real rotated_re;
    real rotated_im;
    real angle;
    real p_re;
    real p_im;
    real q_re;
    real q_im;
    decay = 1.0 - 1.0 / real'(1 << AVERAGE_SHIFT);
    reference = real'(fd_dpi_tr_count(COUNT_ACCUMULATOR) % 65536)
        + real'(fd_dpi_tr_count(COUNT_INTEGRATOR)) / 256.0;
    target = 2.0 * PI * (reference / 131072.0 + tone_lead);
    rotated_re = decay * (lead_re * $cos(target) + lead_im * $sin(target));
    rotated_im = decay * (lead_im * $cos(target) - lead_re * $sin(target));
    if (rotated_im > 0.9) angle = target - PI / 2.0;
    else if (rotated_im < -0.9) angle = target + PI / 2.0;
    else angle = target - $asin(rotated_im);
    lead_re = decay * lead_re + $cos(angle);
    lead_im = decay * lead_im + $sin(angle);
    tone.valid = 1'b1;
    tone.seq = SEQ_W'(seq);
    p_re = $cos(tone_alpha) * $cos(tone_beta);
    p_im = $cos(tone_alpha) * $sin(tone_beta);
    q_re = $sin(tone_alpha) * $cos(tone_gamma);
    q_im = $sin(tone_alpha) * $sin(tone_gamma);
    tone.xx = scaled(p_re, p_im, angle);
    tone.xy = scaled(q_re, q_im, angle);
    tone.yx = scaled(-q_re, q_im, angle);
    tone.yy = scaled(p_re, -p_im, angle);
    return tone;
  endfunction

  // Tone sums of a channel with DGD under a rotation: J diag(e^{j pi D}, e^{-j pi D}) J^H times the
  // tone of the sampling phase, with J = [[c, -s e^{-j phi}], [s e^{j phi}, c]]
  function automatic tone_fb_t dgd_tone(input int seq, input real angle);
    tone_fb_t tone;
    real c;
    real s;
    real half_re;
    real half_im;
    real m_re[2][2];
    real m_im[2][2];
    longint trace_re;
    longint trace_im;
    longint det_re;
    longint det_im;
    real trace_size;
    real det_size;
    c = $cos(dgd_theta);
    s = $sin(dgd_theta);
    half_re = $cos(PI * dgd_symbols);
    half_im = $sin(PI * dgd_symbols);
    // J D J^H = cos(pi D) I + j sin(pi D) [[c^2 - s^2, 2cs e^{-j phi}], [2cs e^{j phi}, s^2 - c^2]]
    m_re[0][0] = half_re;
    m_im[0][0] = half_im * (c * c - s * s);
    m_re[0][1] = half_im * 2.0 * c * s * $sin(dgd_phi);
    m_im[0][1] = half_im * 2.0 * c * s * $cos(dgd_phi);
    m_re[1][0] = -half_im * 2.0 * c * s * $sin(dgd_phi);
    m_im[1][0] = half_im * 2.0 * c * s * $cos(dgd_phi);
    m_re[1][1] = half_re;
    m_im[1][1] = half_im * (s * s - c * c);
    tone.valid = 1'b1;
    tone.seq = SEQ_W'(seq);
    tone.xx = scaled(m_re[0][0], m_im[0][0], angle);
    tone.xy = scaled(m_re[0][1], m_im[0][1], angle);
    tone.yx = scaled(m_re[1][0], m_im[1][0], angle);
    tone.yy = scaled(m_re[1][1], m_im[1][1], angle);

    // Sum and determinant of the fields as sent
    trace_re = longint'(tone.xx.re) + longint'(tone.yy.re);
    trace_im = longint'(tone.xx.im) + longint'(tone.yy.im);
    det_re = longint'(tone.xx.re) * longint'(tone.yy.re) - longint'(tone.xx.im) * longint'(tone.yy.im)
        - longint'(tone.xy.re) * longint'(tone.yx.re) + longint'(tone.xy.im) * longint'(tone.yx.im);
    det_im = longint'(tone.xx.re) * longint'(tone.yy.im) + longint'(tone.xx.im) * longint'(tone.yy.re)
        - longint'(tone.xy.re) * longint'(tone.yx.im) - longint'(tone.xy.im) * longint'(tone.yx.re);
    trace_size = $sqrt(real'(trace_re) ** 2 + real'(trace_im) ** 2) / TONE_AMPLITUDE;
    det_size = $sqrt(real'(det_re) ** 2 + real'(det_im) ** 2) / (TONE_AMPLITUDE * TONE_AMPLITUDE);
    if (trace_size > dgd_trace_worst) dgd_trace_worst = trace_size;
    if (det_size < dgd_determinant_least) dgd_determinant_least = det_size;
    return tone;
  endfunction

  function automatic tone_t scaled(input real re, input real im, input real angle);
    tone_t value;
    value.re = 32'(longint'($floor(TONE_AMPLITUDE * (re * $cos(angle) - im * $sin(angle)) + 0.5)));
    value.im = 32'(longint'($floor(TONE_AMPLITUDE * (re * $sin(angle) + im * $cos(angle)) + 0.5)));
    return value;
  endfunction

  function automatic sample_block_t signal_block();
    sample_block_t block;
    for (int i = 0; i < SPB; i++) begin
      real t;
      t = real'(signal_time + longint'(i));
      block.x[i].re =
          comp_t'(int'($floor(signal_amplitude * $cos(2.0 * PI * signal_frequency * t) + 0.5)));
      block.x[i].im =
          comp_t'(int'($floor(signal_amplitude * $sin(2.0 * PI * signal_frequency * t) + 0.5)));
      block.y[i].re = random_component(700);
      block.y[i].im = random_component(700);
    end
    signal_time += longint'(SPB);
    return block;
  endfunction

  // Sideband ports of one cycle: the tone of the next block may come early, centroids when due
  task automatic drive_sidebands(input bit block_cycle);
    cdc_tr_tone = '0;
    if (!tone_sent && (block_cycle || $urandom_range(3) == 0)) begin
      cdc_tr_tone = tone_next;
      fd_dpi_tr_tone(tone_next);
      tone_sent = 1'b1;
    end
    eq_tr_centroid = '0;
    if (pending_centroids.size() != 0 && pending_centroids[0].earliest <= cycle) begin
      pending_centroid_t pending;
      pending = pending_centroids.pop_front();
      eq_tr_centroid = pending.centroid;
      fd_dpi_tr_centroid(pending.centroid);
    end
  endtask

  task automatic push_model_output(input bit insert);
    expected_t expected;
    bit [31:0] out_tag;
    fd_dpi_tr_output(expected.block, out_tag, expected.centre);
    expected.tag = block_tag_t'(out_tag[$bits(block_tag_t)-1:0]);
    expected.cycle = cycle;
    expected.insert = insert;
    expected_blocks.push_back(expected);
  endtask

  task automatic idle_cycle();
    @(negedge clk);
    cdc_tr_valid = 1'b0;
    cdc_tr_block = 'x;
    drive_sidebands(1'b0);
    if (fd_dpi_tr_idle() != 0) push_model_output(1'b1);
  endtask

  task automatic send_block(input sample_block_t block, input bit commit);
    @(negedge clk);
    cdc_tr_valid = 1'b1;
    cdc_tr_block = block;
    cdc_tr_tag.seq = SEQ_W'(seq_in);
    cdc_tr_tag.commit = commit;
    cdc_tr_tag.drop = 1'b0;
    drive_sidebands(1'b1);
    if (fd_dpi_tr_block(ctrl_tr_cfg, block, int'(cdc_tr_tag)) != 0) push_model_output(1'b0);
    blocks_in++;
    seq_in = (seq_in + 1) % 1024;
    tone_next = tone_for(blocks_in, seq_in);
    tone_sent = 1'b0;
  endtask

  // Idle pattern: a rate in parts per million, bursts of a given length
  task automatic traffic(input int blocks, input int idle_ppm, input int burst_max);
    repeat (blocks) begin
      if (int'($urandom_range(999999)) < idle_ppm) begin
        repeat (int'($urandom_range(burst_max, 1))) idle_cycle();
      end
      send_block(signal_block(), 1'b0);
    end
  endtask

  // Gearbox pattern: one idle cycle every period blocks, the position jittered by a tenth
  task automatic traffic_gearbox(input int blocks, input int period);
    int next_idle;
    next_idle = period + int'($urandom_range(period / 5)) - period / 10;
    for (int b = 0; b < blocks; b++) begin
      if (b == next_idle) begin
        idle_cycle();
        next_idle += period + int'($urandom_range(period / 5)) - period / 10;
      end
      send_block(signal_block(), 1'b0);
    end
  endtask

  task automatic commit(input tr_cfg_t cfg);
    int waited;
    waited = 0;
    while (fd_dpi_tr_count(
        COUNT_MARKER_PENDING
    ) != 0 && waited < 10) begin
      send_block(signal_block(), 1'b0);
      waited++;
    end
    // The active configuration changes some blocks ahead of the marker, as after a bank fill
    ctrl_tr_cfg = cfg;
    repeat (int'($urandom_range(20))) send_block(signal_block(), 1'b0);
    send_block(signal_block(), 1'b1);
  endtask

  task automatic apply_reset(input int length);
    @(negedge clk);
    rst_n = 1'b0;
    cdc_tr_valid = 1'b0;
    cdc_tr_tone = '0;
    eq_tr_centroid = '0;
    expected_blocks.delete();
    pending_centroids.delete();
    repeat (length) @(negedge clk);
    fd_dpi_tr_reset(ctrl_tr_cfg);
    blocks_in = 0;
    seq_in = 0;
    signal_time = 0;
    tone_next = tone_for(0, 0);
    tone_sent = 1'b0;
    rst_n = 1'b1;
  endtask

  task automatic drain();
    int wait_cycles;
    wait_cycles = 0;
    while ((expected_blocks.size() != 0 || pending_centroids.size() != 0) && wait_cycles < 400) begin
      idle_cycle();
      wait_cycles++;
    end
    repeat (4) idle_cycle();
    check(expected_blocks.size() == 0, $sformatf(
          "%0d blocks missing at drain", expected_blocks.size()));
  endtask

  // Status after the pipeline has settled
  task automatic check_status(input string name);
    bit [$bits(tr_status_t)-1:0] status;
    tr_status_t expected;
    fd_dpi_tr_status(status);
    expected = tr_status_t'(status);
    check(tr_ctrl_status.clock_offset == expected.clock_offset, $sformatf(
          "%s: clock_offset %0d, expected %0d",
          name,
          tr_ctrl_status.clock_offset,
          expected.clock_offset
          ));
  endtask

  // Samples out plus samples held equal samples in plus two per symbol step, with no drop
  task automatic check_accounting(input string name, input longint steps_expected);
    longint samples_in;
    longint samples_out;
    longint held;
    longint steps;
    samples_in = fd_dpi_tr_count(COUNT_BLOCKS_IN) * longint'(SPB);
    held = fd_dpi_tr_count(COUNT_HELD);
    steps = fd_dpi_tr_count(COUNT_STEPS_UP) - fd_dpi_tr_count(COUNT_STEPS_DOWN);
    samples_out = longint'(blocks_out) * longint'(SPB);
    $display(
        "%s: %0d blocks in, %0d out, %0d inserts, %0d skips, %0d drops, symbol steps %0d up %0d down",
        name, fd_dpi_tr_count(COUNT_BLOCKS_IN), blocks_out, fd_dpi_tr_count(COUNT_INSERTS),
        fd_dpi_tr_count(COUNT_SKIPS), fd_dpi_tr_count(COUNT_DROPS), fd_dpi_tr_count(COUNT_STEPS_UP
        ), fd_dpi_tr_count(COUNT_STEPS_DOWN));
    check(fd_dpi_tr_count(COUNT_DROPS) == 0 && overflow_pulses == 0, $sformatf(
          "%s: no overflow", name));
    check(samples_out + held == samples_in + 2 * steps, $sformatf(
          "%s: samples out %0d + held %0d, in %0d + 2 x steps %0d",
          name,
          samples_out,
          held,
          samples_in,
          steps
          ));
    check(steps >= steps_expected - 2 && steps <= steps_expected + 2, $sformatf(
          "%s: %0d symbol steps, the tone drifted %0d symbols", name, steps, steps_expected));
  endtask

  function automatic void counters_clear();
    blocks_out = 0;
    overflow_pulses = 0;
    inserts_out = 0;
  endfunction


  // A tone for a fixed delay of 0.15 symbol: the loop settles there and the data follow
  task automatic phase_fixed(input tr_cfg_t cfg);
    longint accumulator;
    real settle;
    ctrl_tr_cfg = cfg;
    tone_pattern = TONE_FIXED;
    tone_delay = 0.15;
    centroid_pattern = 0;
    apply_reset(4);
    counters_clear();
    signal_delay = 2.0 * 0.15;
    signal_check = 1'b1;
    traffic(600, 20000, 3);
    drain();
    signal_check = 1'b0;
    accumulator = fd_dpi_tr_count(COUNT_ACCUMULATOR);
    settle = real'(accumulator) / 131072.0;
    $display(
        "fixed delay: accumulator %0d (%0.5f symbol, tone 0.15), worst output error %0.2f LSB over %0d blocks",
        accumulator, settle, $sqrt(signal_worst), signal_checked);
    check(settle > 0.149 && settle < 0.151, $sformatf(
          "loop settles at %0.5f symbol for a 0.15 symbol tone", settle));
    check(signal_checked > 300 && signal_worst < 16.0, $sformatf(
          "output is the input delayed by 1.3 samples (worst %0.2f LSB)", $sqrt(signal_worst)));
    check_status("fixed delay");
  endtask

  // Centroid feedback and the tracking gear, switched by commits in traffic. A centroid just
  // inside the dead zone takes no step. Late and early centroids then take whole-symbol steps 512
  // blocks apart, first on a fixed tone and then on a drifting one, whose symbol steps move the
  // fill of the repacker so that a removal can meet exactly one held block. The last drift is
  // faster than the idle cycles clear, so that a repeat can meet a nearly full repacker.
  task automatic phase_centroid(input tr_cfg_t cfg);
    ctrl_tr_cfg = cfg;
    tone_pattern = TONE_FIXED;
    tone_delay = 0.15;
    centroid_pattern = 1;
    centroid_constant = 23;
    apply_reset(4);
    counters_clear();
    centre_steps_seen = 0;
    traffic(100, 20000, 3);
    cfg.centroid_enable = 1'b1;
    commit(cfg);
    traffic(600, 50000, 4);
    drain();
    check(centre_steps_seen == 0 && fd_dpi_tr_count(COUNT_CENTRE_DOWN) == 0, $sformatf(
          "no centering step at a centroid of 23 (%0d seen)", centre_steps_seen));
    centroid_constant = -23;
    traffic(300, 50000, 4);
    drain();
    check(centre_steps_seen == 0 && fd_dpi_tr_count(COUNT_CENTRE_UP) == 0, $sformatf(
          "no centering step at a centroid of -23 (%0d seen)", centre_steps_seen));
    centre_steps(cfg, 24, -1, 50000);
    cfg.track = 1'b1;
    commit(cfg);
    centre_steps(cfg, -24, 1, 50000);
    tone_pattern = TONE_DRIFT;
    tone_drift = -0.02;
    tone_ramp = 400.0;
    centre_steps(cfg, 112, -1, 50000);
    tone_drift = 0.05;
    centre_steps(cfg, -112, 1, 3000);

    // Faster than any idle cycle could clear, until a repeat has met a nearly full repacker
    tone_drift = 0.1;
    centroid_constant = -112;
    while (fd_dpi_tr_count(COUNT_CENTRE_WAITS) == 0 && fd_dpi_tr_count(COUNT_CENTRE_UP) < 60)
      traffic(50, 0, 1);
    check(fd_dpi_tr_count(COUNT_CENTRE_WAITS) != 0, $sformatf(
          "a repeat waits for the repacker (%0d steps up)", fd_dpi_tr_count(COUNT_CENTRE_UP)));
    drain();
    tone_pattern = TONE_FIXED;
    tone_ramp = 0.0;
    centroid_pattern = 2;
    traffic(300, 50000, 4);
    cfg.centroid_enable = 1'b0;
    cfg.track = 1'b0;
    commit(cfg);
    traffic(100, 50000, 4);
    drain();
    check(centre_steps_seen == int'(fd_dpi_tr_count(COUNT_CENTRE_UP) + fd_dpi_tr_count(
          COUNT_CENTRE_DOWN)), $sformatf(
          "%0d blocks carried a centering step, the model took %0d", centre_steps_seen,
          fd_dpi_tr_count(COUNT_CENTRE_UP) + fd_dpi_tr_count(COUNT_CENTRE_DOWN)));
    $display(
        "centering: %0d steps up, %0d down, %0d repeats, %0d removals, %0d emits held back, %0d repeats waiting",
        fd_dpi_tr_count(COUNT_CENTRE_UP), fd_dpi_tr_count(COUNT_CENTRE_DOWN),
        fd_dpi_tr_count(COUNT_CENTRE_REPEATS), fd_dpi_tr_count(COUNT_CENTRE_REMOVALS),
        fd_dpi_tr_count(COUNT_CENTRE_HELD), fd_dpi_tr_count(COUNT_CENTRE_WAITS));
    check_status("centroid");
  endtask

  // Input block of the last centering step, from the hold count
  function automatic longint step_block();
    return fd_dpi_tr_count(COUNT_BLOCKS_IN) - 1 - (511 - fd_dpi_tr_count(COUNT_CENTRE_HOLD));
  endfunction

  // A constant centroid beyond the threshold takes steps of the expected sign 512 blocks apart,
  // each moving the accumulator by one symbol, with commits in traffic. After the third step the
  // centroid returns to 0.
  task automatic centre_steps(input tr_cfg_t cfg, input int centroid, input int sign,
                             input int idle_ppm);
    int count_same;
    int count_other;
    longint steps_before;
    longint other_before;
    longint accumulator_before;
    longint loop_move;
    longint blocks_before;
    longint blocks_first;
    longint blocks_third;
    longint last_commit;
    int seen_before;
    drain();
    count_same = sign < 0 ? COUNT_CENTRE_DOWN : COUNT_CENTRE_UP;
    count_other = sign < 0 ? COUNT_CENTRE_UP : COUNT_CENTRE_DOWN;
    centroid_constant = centroid;
    steps_before = fd_dpi_tr_count(count_same);
    other_before = fd_dpi_tr_count(count_other);
    accumulator_before = fd_dpi_tr_count(COUNT_ACCUMULATOR);
    blocks_before = fd_dpi_tr_count(COUNT_BLOCKS_IN);
    blocks_first = -1;
    last_commit = fd_dpi_tr_count(COUNT_BLOCKS_IN);
    seen_before = centre_steps_seen;
    while (fd_dpi_tr_count(count_same) - steps_before < 3
           && fd_dpi_tr_count(COUNT_BLOCKS_IN) - blocks_before < 2500) begin
      traffic(1, idle_ppm, 4);
      if (blocks_first < 0 && fd_dpi_tr_count(count_same) != steps_before)
        blocks_first = step_block();
      // Commits stay far apart, as control issues them
      if (int'($urandom_range(99)) == 0
          && fd_dpi_tr_count(COUNT_BLOCKS_IN) - last_commit > 60) begin
        commit(cfg);
        last_commit = fd_dpi_tr_count(COUNT_BLOCKS_IN);
      end
    end
    blocks_third = step_block();
    centroid_constant = 0;
    traffic(150, 50000, 4);
    drain();
    check(fd_dpi_tr_count(count_same) - steps_before == 3
          && fd_dpi_tr_count(count_other) == other_before, $sformatf(
          "centroid %0d: three steps of %0d, model took %0d", centroid, sign,
          fd_dpi_tr_count(count_same) - steps_before));
    check(blocks_third - blocks_first == 1024, $sformatf(
          "centroid %0d: the third step %0d blocks after the first", centroid,
          blocks_third - blocks_first));
    check(centre_steps_seen - seen_before == 3, $sformatf(
          "centroid %0d: three blocks carry a step, %0d seen", centroid,
          centre_steps_seen - seen_before));
    loop_move = fd_dpi_tr_count(COUNT_ACCUMULATOR) - accumulator_before
        - longint'(3 * sign) * 131072;
    if (tone_pattern == TONE_FIXED)
      check(loop_move > -1310 && loop_move < 1310, $sformatf(
            "centroid %0d: the accumulator moves by %0d symbols and %0d units of loop", centroid,
            3 * sign, loop_move));
  endtask

  // Random tone sums with long idle bursts and a reset in mid-traffic
  task automatic phase_random(input tr_cfg_t cfg);
    ctrl_tr_cfg = cfg;
    tone_pattern = TONE_RANDOM;
    centroid_pattern = 2;
    apply_reset(4);
    counters_clear();
    cfg.centroid_enable = 1'b1;
    commit(cfg);
    traffic(400, 20000, 300);
    apply_reset(3);
    traffic(300, 100000, 40);
    drain();
    check_status("random tones");
  endtask

  // Weak and zero tone sums, as without signal
  task automatic phase_zero(input tr_cfg_t cfg);
    ctrl_tr_cfg = cfg;
    tone_pattern = TONE_WEAK;
    centroid_pattern = 0;
    apply_reset(4);
    counters_clear();
    traffic(300, 20000, 5);
    drain();
    check_status("zero tones");
  endtask

  // Fast drift and no idle cycles until the repacker holds a block, then one idle cycle inserts it.
  // After that the repacker overflows, with markers placed where a drop discards them. The drift
  // of 0.1 symbol per block is far outside the clock offset range and the loop error wraps at half
  // a symbol, so the loop cannot pull in from rest. The drift therefore ramps up over 1000 blocks,
  // slowly enough that the loop follows it with about 0.03 symbol of error.
  task automatic phase_overflow(input tr_cfg_t cfg);
    tone_pattern = TONE_DRIFT;
    tone_delay = 0.0;
    tone_drift = 0.1;
    tone_ramp = 1000.0;
    centroid_pattern = 0;
    ctrl_tr_cfg = cfg;
    apply_reset(2);
    counters_clear();
    while (fd_dpi_tr_count(
        COUNT_HELD
    ) < longint'(SPB) && fd_dpi_tr_count(
        COUNT_BLOCKS_IN
    ) < 2000)
      send_block(signal_block(), 1'b0);
    check(fd_dpi_tr_count(COUNT_HELD) >= longint'(SPB), "repacker builds a surplus block");
    idle_cycle();
    check(fd_dpi_tr_count(COUNT_INSERTS) == 1, "insert on the first idle cycle");
    repeat (5) idle_cycle();
    while (fd_dpi_tr_count(
        COUNT_MARKER_MOVES
    ) < 2 && fd_dpi_tr_count(
        COUNT_BLOCKS_IN
    ) < 20000) begin
      if (fd_dpi_tr_count(
              COUNT_HELD
          ) == longint'(2 * SPB - 2) && fd_dpi_tr_count(
              COUNT_MARKER_PENDING
          ) == 0 && fd_dpi_tr_peek_step(
              ctrl_tr_cfg
          ) == 1)
        send_block(signal_block(), 1'b1);
      else send_block(signal_block(), 1'b0);
    end
    drain();
    check(fd_dpi_tr_count(COUNT_DROPS) > 0, $sformatf(
          "%0d drops forced", fd_dpi_tr_count(COUNT_DROPS)));
    check(fd_dpi_tr_count(COUNT_MARKER_MOVES) >= 2, $sformatf(
          "%0d markers moved by a drop", fd_dpi_tr_count(COUNT_MARKER_MOVES)));
    check(longint'(overflow_pulses) == fd_dpi_tr_count(COUNT_DROPS), $sformatf(
          "%0d overflow pulses for %0d drops", overflow_pulses, fd_dpi_tr_count(COUNT_DROPS)));
    check(inserts_out >= 1, $sformatf("%0d inserts compared", inserts_out));
    tone_ramp = 0.0;
  endtask

  // Clock offset of +100 and -100 ppm over the symbol span at a 200 ppm idle rate
  task automatic phase_ppm(input tr_cfg_t cfg, input int symbols);
    int blocks;
    blocks = symbols / LANES;
    for (int direction = 1; direction >= -1; direction -= 2) begin
      string name;
      name = direction > 0 ? "+100 ppm" : "-100 ppm";
      tone_pattern = TONE_DRIFT;
      tone_drift = real'(direction) * 100.0e-6 * real'(LANES);
      tone_delay = 0.0;
      centroid_pattern = 0;
      ctrl_tr_cfg = cfg;
      apply_reset(2);
      counters_clear();
      traffic_gearbox(blocks, 5000);
      drain();
      check_accounting(name, longint'($floor(tone_drift * real'(blocks))));
      check_status(name);
    end
  endtask

  // Half a symbol of DGD under several rotations: the summed tone vanishes and the determinant
  // still carries the sampling phase, so the loop settles there modulo half a symbol
  task automatic phase_dgd(input tr_cfg_t cfg);
    real theta[4];
    real phi[4];
    real tau[4];
    theta[0] = 0.0;
    theta[1] = PI / 6.0;
    theta[2] = PI / 4.0;
    theta[3] = 2.0 * PI * real'($urandom_range(9999)) / 10000.0;
    phi[0] = 0.0;
    phi[1] = 0.0;
    phi[2] = 0.0;
    phi[3] = 2.0 * PI * real'($urandom_range(9999)) / 10000.0;
    tau[0] = 0.15;
    tau[1] = -0.1;
    tau[2] = 0.2;
    // Any phase in -0.2 ... 0.2 symbol, or half a symbol beyond, where the loop settles on the first
    tau[3] = real'(int'($urandom_range(400)) - 200) / 1000.0 + 0.5 * real'($urandom_range(1));
    for (int r = 0; r < 4; r++) begin
      real target;
      real settle;
      real distance;
      longint accumulator;
      string name;
      target = tau[r] - 0.5 * $floor(tau[r] / 0.5 + 0.5);
      name = $sformatf("DGD %0.1f symbol, rotation %0.1f deg, phase %0.3f deg, tone %0.3f symbol",
                       dgd_symbols, theta[r] * 180.0 / PI, phi[r] * 180.0 / PI, tau[r]);
      dgd_theta = theta[r];
      dgd_phi = phi[r];
      dgd_trace_worst = 0.0;
      dgd_determinant_least = 1.0e9;
      ctrl_tr_cfg = cfg;
      tone_pattern = TONE_DGD;
      tone_delay = tau[r];
      centroid_pattern = 0;
      apply_reset(3);
      counters_clear();
      signal_delay = 2.0 * target;
      signal_worst = 0.0;
      signal_checked = 0;
      // A 0.2 symbol step still rings at block 200, so the data are compared from block 400 on
      signal_from = 400;
      signal_check = 1'b1;
      traffic(700, 20000, 3);
      drain();
      signal_check = 1'b0;
      signal_from = 200;
      accumulator = fd_dpi_tr_count(COUNT_ACCUMULATOR);
      settle = real'(accumulator) / 131072.0;
      distance = settle - tau[r] - 0.5 * $floor((settle - tau[r]) / 0.5 + 0.5);
      $display(
          "%s: summed tone at most %0.6f, determinant at least %0.6f of full scale, accumulator %0d (%0.5f symbol, expected %0.5f modulo 0.5), worst output error %0.2f LSB at seq %0d over %0d blocks",
          name, dgd_trace_worst, dgd_determinant_least, accumulator, settle, target,
          $sqrt(signal_worst), signal_worst_seq, signal_checked);
      check(dgd_trace_worst < 1.0e-6, $sformatf("%s: summed tone vanishes (%0.6f)", name,
                                                dgd_trace_worst));
      check(dgd_determinant_least > 0.999, $sformatf("%s: determinant at full scale (%0.6f)",
                                                     name, dgd_determinant_least));
      check(distance > -0.001 && distance < 0.001, $sformatf(
            "%s: loop settles at %0.5f symbol, the injected phase modulo half a symbol", name,
            settle));
      check(signal_checked > 250 && signal_worst < 16.0, $sformatf(
            "%s: output is the input delayed by %0.3f samples (worst %0.2f LSB)", name,
            1.0 + signal_delay, $sqrt(signal_worst)));
      check_status(name);
    end
  endtask

  // Strong acquisition gains committed in traffic (an effective integral shift of 6 at LANES = 16
  // and 8 at LANES = 8, below the stable range). The loop starts open under a fast drift, so the
  // first error is many symbols. Then a tone that keeps a fifth of a symbol ahead of the loop
  // drives the integrator into one rail and, turned round, into the other. The average would
  // smooth a plain drift that fast to nothing, so the tone follows the loop instead. Random tones
  // and centroids close the phase.
  task automatic phase_gains(input tr_cfg_t cfg);
    longint integrator;
    longint integrator_top;
    longint integrator_bottom;
    longint rail_top;
    longint rail_bottom;
    cfg.loop_enable = 1'b0;
    ctrl_tr_cfg = cfg;
    tone_pattern = TONE_DRIFT;
    tone_delay = 0.0;
    tone_drift = 0.2;
    centroid_pattern = 2;
    apply_reset(4);
    counters_clear();
    traffic(100, 20000, 6);
    cfg.loop_enable = 1'b1;
    cfg.centroid_enable = 1'b1;
    cfg.kp_shift_acq = 5'(6 - GAIN_SCALE);
    cfg.ki_shift_acq = 5'd0;
    cfg.kp_shift_trk = 5'd23;
    cfg.ki_shift_trk = 5'd6;
    commit(cfg);
    integrator_top = 0;
    integrator_bottom = 0;
    rail_top = longint'((1 << 23) - 1);
    rail_bottom = -longint'(1 << 23);
    watchdog_cycles = cycle + 400000;

    // A fifth of a symbol ahead, then behind
    tone_pattern = TONE_LEAD;
    lead_re = 0.0;
    lead_im = 0.0;
    for (int side = 0; side < 2; side++) begin
      tone_lead = side == 0 ? 0.2 : -0.2;
      for (int chunk = 0; chunk < 200; chunk++) begin
        traffic(20, 200000, 6);
        integrator = fd_dpi_tr_count(COUNT_INTEGRATOR);
        if (integrator > integrator_top) integrator_top = integrator;
        if (integrator < integrator_bottom) integrator_bottom = integrator;
        if (side == 0 && integrator_top == rail_top) break;
        if (side == 1 && integrator_bottom == rail_bottom) break;
      end
      $display("strong gains: integrator between %0d and %0d with the tone %0.1f symbol ahead",
               integrator_bottom, integrator_top, tone_lead);
      traffic(60, 200000, 6);
    end

    tone_pattern = TONE_RANDOM;
    traffic(400, 200000, 6);
    cfg.track = 1'b1;
    commit(cfg);
    traffic(200, 200000, 6);
    drain();
    $display("strong gains: integrator between %0d and %0d", integrator_bottom, integrator_top);
    check(integrator_top == rail_top && integrator_bottom == rail_bottom,
          $sformatf("integrator reaches both rails (%0d, %0d)", integrator_bottom, integrator_top));
    check_status("strong gains");
  endtask

  initial begin
    tr_cfg_t cfg;
    int symbols_per_run;
    string only;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("symbols=%d", symbols_per_run)) symbols_per_run = 1 << 20;
    void'($urandom(seed));
    cycle = 0;
    watchdog_cycles = 4000000;
    rst_n = 1'b0;
    cdc_tr_valid = 1'b0;
    cdc_tr_tag = '0;
    cdc_tr_tone = '0;
    eq_tr_centroid = '0;
    signal_check = 1'b0;
    signal_amplitude = 1000.0;
    signal_frequency = 1.0 / 32.0;
    signal_worst = 0.0;
    signal_checked = 0;
    signal_from = 200;
    tone_alpha = 0.6;
    tone_beta = 0.4;
    tone_gamma = -1.1;
    tone_drift = 0.0;
    tone_ramp = 0.0;
    tone_lead = 0.0;
    lead_re = 0.0;
    lead_im = 0.0;
    dgd_symbols = 0.5;
    dgd_theta = 0.0;
    dgd_phi = 0.0;
    centroid_pattern = 0;
    centroid_constant = 0;
    check_layout();

    cfg = '0;
    cfg.loop_enable = 1'b1;
    cfg.kp_shift_acq = 5'(4 - GAIN_SCALE);
    cfg.ki_shift_acq = 5'(8 - 2 * GAIN_SCALE);
    cfg.kp_shift_trk = 5'(6 - GAIN_SCALE);
    cfg.ki_shift_trk = 5'(12 - 2 * GAIN_SCALE);
    ctrl_tr_cfg = cfg;

    if (!$value$plusargs("only=%s", only)) only = "all";
    if (only == "all" || only == "fixed") phase_fixed(cfg);
    if (only == "all" || only == "centroid") phase_centroid(cfg);
    if (only == "all" || only == "random") phase_random(cfg);
    if (only == "all" || only == "zero") phase_zero(cfg);
    if (only == "all" || only == "overflow") phase_overflow(cfg);
    if (only == "all" || only == "ppm") phase_ppm(cfg, symbols_per_run);
    if (only == "all" || only == "dgd") phase_dgd(cfg);
    if (only == "all" || only == "gains") phase_gains(cfg);
    finish_report();
  end
endmodule
