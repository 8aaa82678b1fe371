// Equalizer unit test against the reference model
module tb_equalizer;
  import fd_pkg::*;
  import fd_model_dpi_pkg::*;

  localparam int LATENCY_BLOCK = 9;
  localparam int LATENCY_CENTROID = 17;
  localparam int LATENCY_SINGULARITY = (LANES >= 128) ? 21 : 19;
  localparam int ERROR_LEAD = 8;
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam real PI = 3.14159265358979323846;

  `include "fd_tb_clock.svh"

  logic tr_eq_valid;
  sample_block_t tr_eq_block;
  block_tag_t tr_eq_tag;
  centre_shift_t tr_eq_centre;
  error_fb_t cpr_eq_error;
  eq_cfg_t ctrl_eq_cfg;
  logic eq_foe_valid;
  symbol_block_t eq_foe_block;
  block_tag_t eq_foe_tag;
  centroid_fb_t eq_tr_centroid;
  eq_status_t eq_ctrl_status;

  fd_equalizer dut (
      .clk(clk),
      .rst_n(rst_n),
      .tr_eq_valid(tr_eq_valid),
      .tr_eq_block(tr_eq_block),
      .tr_eq_tag(tr_eq_tag),
      .tr_eq_centre(tr_eq_centre),
      .cpr_eq_error(cpr_eq_error),
      .ctrl_eq_cfg(ctrl_eq_cfg),
      .eq_foe_valid(eq_foe_valid),
      .eq_foe_block(eq_foe_block),
      .eq_foe_tag(eq_foe_tag),
      .eq_tr_centroid(eq_tr_centroid),
      .eq_ctrl_status(eq_ctrl_status)
  );

  typedef struct {
    symbol_block_t block;
    block_tag_t tag;
    centroid_fb_t centroid;
    longint cycle;
  } expected_t;

  typedef struct {
    error_fb_t error;
    longint earliest;
  } pending_error_t;

  expected_t expected_blocks[$];
  expected_t expected_centroids[$];
  longint expected_singularity[$];
  pending_error_t pending_errors[$];
  longint error_sent_cycle[1024];
  bit error_expected[1024];
  int seed;
  int idle_percent;
  int long_gap_percent;
  int seq_next;
  int blocks_out;
  int centroids_out;
  int singularities_out;
  int errors_sent;
  bit errors_enable;
  int error_delay_max;
  bit centroid_seen;
  logic signed [7:0] centroid_last;
  bit modulus_enable;
  real modulus_sum;
  int modulus_count;

  // Channel: QPSK at two samples per symbol through a Jones matrix
  real jones_re[2][2];
  real jones_im[2][2];
  real symbol_previous[2][2];
  int channel_format;
  bit channel_aligned;
  int gain_percent;

  // Centering step for the next block, as timing recovery would announce it
  int centre_next;

  // Output monitor
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (eq_foe_valid === 1'b1) begin
        expected_t expected;
        if (expected_blocks.size() == 0) begin
          check(1'b0, "output block without an input block");
        end else begin
          expected = expected_blocks.pop_front();
          check(eq_foe_block == expected.block, $sformatf(
                "block seq %0d bit-exact", expected.tag.seq));
          if (eq_foe_block != expected.block) show_difference(expected.block, eq_foe_block);
          check(eq_foe_tag == expected.tag, $sformatf(
                "tag seq %0d, seen seq %0d", expected.tag.seq, eq_foe_tag.seq));
          check(cycle - expected.cycle == longint'(LATENCY_BLOCK), $sformatf(
                "block latency %0d, expected %0d", cycle - expected.cycle, LATENCY_BLOCK));
          if (modulus_enable) measure_modulus(expected.block);
          blocks_out++;
        end
      end
      if (centroid_seen) begin
        check(eq_ctrl_status.centroid == centroid_last, $sformatf(
              "status centroid %0d, last sent %0d", eq_ctrl_status.centroid, centroid_last));
      end
      centroid_seen = 1'b0;
      if (eq_tr_centroid.valid === 1'b1) begin
        expected_t expected;
        if (expected_centroids.size() == 0) begin
          check(1'b0, "centroid without an input block");
        end else begin
          expected = expected_centroids.pop_front();
          check(eq_tr_centroid == expected.centroid, $sformatf(
                "centroid seq %0d: expected %0d, seen seq %0d offset %0d",
                expected.centroid.seq,
                expected.centroid.offset,
                eq_tr_centroid.seq,
                eq_tr_centroid.offset
                ));
          check(cycle - expected.cycle == longint'(LATENCY_CENTROID), $sformatf(
                "centroid latency %0d, expected %0d", cycle - expected.cycle, LATENCY_CENTROID));
          centroid_last = expected.centroid.offset;
          centroid_seen = 1'b1;
          centroids_out++;
        end
      end
      if (eq_ctrl_status.singularity === 1'b1) begin
        if (expected_singularity.size() == 0) begin
          check(1'b0, "singularity pulse without a trigger in the model");
        end else begin
          longint trigger;
          trigger = expected_singularity.pop_front();
          check(cycle - trigger == longint'(LATENCY_SINGULARITY), $sformatf(
                "singularity latency %0d, expected %0d", cycle - trigger, LATENCY_SINGULARITY));
          singularities_out++;
        end
      end
    end
  end

  function automatic void show_difference(input symbol_block_t expected, input symbol_block_t seen);
    for (int i = 0; i < LANES; i++) begin
      if (expected.x[i] != seen.x[i] || expected.y[i] != seen.y[i]) begin
        $display(
            "  first difference at lane %0d: expected x (%0d, %0d) y (%0d, %0d), seen x (%0d, %0d) y (%0d, %0d)",
            i, int'(expected.x[i].re), int'(expected.x[i].im), int'(expected.y[i].re),
            int'(expected.y[i].im), int'(seen.x[i].re), int'(seen.x[i].im), int'(seen.y[i].re),
            int'(seen.y[i].im));
        break;
      end
    end
  endfunction

  // Mean of ||z|^2 - R| / R over both outputs, the constant modulus cost
  function automatic void measure_modulus(input symbol_block_t block);
    for (int k = 0; k < LANES; k++) begin
      real px;
      real py;
      px = real'(block.x[k].re) ** 2 + real'(block.x[k].im) ** 2;
      py = real'(block.y[k].re) ** 2 + real'(block.y[k].im) ** 2;
      modulus_sum += (px > 524288.0 ? px - 524288.0 : 524288.0 - px) / 524288.0;
      modulus_sum += (py > 524288.0 ? py - 524288.0 : 524288.0 - py) / 524288.0;
      modulus_count += 2;
    end
  endfunction

  function automatic void set_jones(input real theta, input real phi);
    jones_re[0][0] = $cos(theta);
    jones_im[0][0] = 0.0;
    jones_re[0][1] = -$sin(theta) * $cos(phi);
    jones_im[0][1] = -$sin(theta) * $sin(phi);
    jones_re[1][0] = $sin(theta) * $cos(phi);
    jones_im[1][0] = -$sin(theta) * $sin(phi);
    jones_re[1][1] = $cos(theta);
    jones_im[1][1] = 0.0;
  endfunction

  function automatic real level(input int format);
    int points;
    int index;
    points = (format == 1) ? 4 : 2;
    index  = int'($urandom_range(points - 1));
    if (format == 1) return (real'(2 * index - 3)) / $sqrt(5.0);
    return index == 0 ? -1.0 : 1.0;
  endfunction

  function automatic comp_t to_component(input real value);
    int level_int;
    level_int = int'($floor(value + 0.5));
    if (level_int > 2047) level_int = 2047;
    if (level_int < -2048) level_int = -2048;
    return comp_t'(level_int);
  endfunction

  // One block of LANES symbols per polarization, the odd samples halfway between symbols
  function automatic sample_block_t channel_block();
    sample_block_t block;
    real scale;
    scale = 512.0 * real'(gain_percent) / 100.0;
    for (int k = 0; k < LANES; k++) begin
      real symbol[2][2];
      real sample[2][2] [2];
      for (int p = 0; p < 2; p++) begin
        symbol[p][0] = level(channel_format);
        symbol[p][1] = level(channel_format);
        for (int c = 0; c < 2; c++) begin
          sample[0][p][c] = symbol_previous[p][c];
          sample[1][p][c] = 0.5 * (symbol_previous[p][c] + symbol[p][c]);
          symbol_previous[p][c] = symbol[p][c];
        end
      end
      for (int h = 0; h < 2; h++) begin
        real out_re[2];
        real out_im[2];
        for (int q = 0; q < 2; q++) begin
          out_re[q] = 0.0;
          out_im[q] = 0.0;
          for (int p = 0; p < 2; p++) begin
            out_re[q] += jones_re[q][p] * sample[h][p][0] - jones_im[q][p] * sample[h][p][1];
            out_im[q] += jones_re[q][p] * sample[h][p][1] + jones_im[q][p] * sample[h][p][0];
          end
        end
        block.x[2*k+h].re = to_component(scale * out_re[0]);
        block.x[2*k+h].im = to_component(scale * out_im[0]);
        block.y[2*k+h].re = to_component(scale * (channel_aligned ? out_re[0] : out_re[1]));
        block.y[2*k+h].im = to_component(scale * (channel_aligned ? out_im[0] : out_im[1]));
      end
    end
    return block;
  endfunction

  // Decision error of an output block, e = d - z with QPSK decisions
  function automatic error_fb_t decision_error(input symbol_block_t block, input int seq);
    error_fb_t error;
    error.valid = 1'b1;
    error.seq   = SEQ_W'(seq);
    for (int k = 0; k < LANES; k++) begin
      error.error.x[k].re =
          to_component((block.x[k].re >= 0 ? 512.0 : -512.0) - real'(block.x[k].re));
      error.error.x[k].im =
          to_component((block.x[k].im >= 0 ? 512.0 : -512.0) - real'(block.x[k].im));
      error.error.y[k].re =
          to_component((block.y[k].re >= 0 ? 512.0 : -512.0) - real'(block.y[k].re));
      error.error.y[k].im =
          to_component((block.y[k].im >= 0 ? 512.0 : -512.0) - real'(block.y[k].im));
    end
    return error;
  endfunction

  // Error port: at most one error per cycle, in seq order
  task automatic drive_error_port();
    cpr_eq_error = '0;
    if (pending_errors.size() != 0 && pending_errors[0].earliest <= cycle) begin
      pending_error_t pending;
      pending = pending_errors.pop_front();
      cpr_eq_error = pending.error;
      fd_dpi_eq_error(pending.error);
      error_sent_cycle[pending.error.seq] = cycle;
      errors_sent++;
    end
  endtask

  task automatic idle_cycle();
    @(negedge clk);
    tr_eq_valid = 1'b0;
    tr_eq_block = 'x;
    tr_eq_centre = 'x;
    drive_error_port();
  endtask

  task automatic random_idle();
    int length;
    length = 0;
    if (int'($urandom_range(99)) < long_gap_percent) length = int'($urandom_range(300, 60));
    else if (int'($urandom_range(99)) < idle_percent) length = int'($urandom_range(3, 1));
    repeat (length) idle_cycle();
  endtask

  // The error of block seq - DELAY_EQ_LONG must be in ERROR_LEAD cycles before the block
  function automatic bit error_due_pending(input int seq);
    int source;
    source = (seq - DELAY_EQ_LONG + 1024) % 1024;
    if (!error_expected[source]) return 1'b0;
    return error_sent_cycle[source] < 0 || cycle - error_sent_cycle[source] < longint'(ERROR_LEAD);
  endfunction

  task automatic send_block(input sample_block_t block, input bit commit);
    expected_t expected;
    bit [31:0] out_tag;
    int stall;
    stall = 0;
    while (error_due_pending(
        seq_next
    ) && stall < 2000) begin
      idle_cycle();
      stall++;
    end
    check(stall < 2000, "error of the update block arrives");
    @(negedge clk);
    tr_eq_valid = 1'b1;
    tr_eq_block = block;
    tr_eq_tag.seq = SEQ_W'(seq_next);
    tr_eq_tag.commit = commit;
    tr_eq_tag.drop = 1'($urandom_range(7) == 0);
    tr_eq_centre = centre_for(centre_next);
    centre_next = 0;
    drive_error_port();
    fd_dpi_eq_block(ctrl_eq_cfg, block, int'(tr_eq_tag), tr_eq_centre, expected.block, out_tag,
                    expected.centroid);
    expected.tag   = block_tag_t'(out_tag[$bits(block_tag_t)-1:0]);
    expected.cycle = cycle;
    expected_blocks.push_back(expected);
    expected_centroids.push_back(expected);
    if (fd_dpi_eq_count(3) != 0) expected_singularity.push_back(cycle);
    error_sent_cycle[seq_next] = -1;
    error_expected[seq_next]   = errors_enable;
    if (errors_enable) begin
      pending_error_t pending;
      int delay;
      delay = ($urandom_range(7) == 0) ? int'($urandom_range(error_delay_max)) :
          int'($urandom_range(12));
      pending.error = decision_error(expected.block, seq_next);
      pending.earliest = cycle + longint'(LATENCY_BLOCK + delay);
      pending_errors.push_back(pending);
    end
    seq_next = (seq_next + 1) % 1024;
  endtask

  // The pair holds two random samples with a step of -1 and is zero otherwise
  function automatic centre_shift_t centre_for(input int step);
    centre_shift_t centre;
    centre = '0;
    centre.step = 2'(step);
    if (step < 0) begin
      for (int i = 0; i < 2; i++) begin
        centre.x[i].re = random_component(600);
        centre.x[i].im = random_component(600);
        centre.y[i].re = random_component(600);
        centre.y[i].im = random_component(600);
      end
    end
    return centre;
  endfunction

  // A centering step on the next block, or on the marked block of a commit
  task automatic centre_step(input int step, input int blocks_after);
    centre_next = step;
    random_idle();
    send_block(channel_block(), 1'b0);
    traffic(blocks_after);
  endtask

  task automatic centre_commit(input int step, input eq_cfg_t cfg, input int blocks_after);
    int blocks_ahead;
    ctrl_eq_cfg = cfg;
    blocks_ahead = int'($urandom_range(20));
    traffic(blocks_ahead);
    random_idle();
    centre_next = step;
    send_block(channel_block(), 1'b1);
    traffic(blocks_after);
  endtask

  task automatic traffic(input int blocks);
    repeat (blocks) begin
      random_idle();
      send_block(channel_block(), 1'b0);
    end
  endtask

  // The active configuration changes some blocks ahead of the marker, as after a bank fill
  task automatic commit(input eq_cfg_t cfg);
    int blocks_ahead;
    int changed_seq;
    changed_seq = seq_next;
    ctrl_eq_cfg = cfg;
    blocks_ahead = int'($urandom_range(20));
    repeat (blocks_ahead) begin
      random_idle();
      send_block(channel_block(), 1'b0);
    end
    random_idle();
    $display(
        "commit: configuration changed before seq %0d, marked seq %0d, mode %0d format %0d freeze %0b",
        changed_seq, seq_next, cfg.mode, cfg.format, cfg.freeze);
    send_block(channel_block(), 1'b1);
  endtask

  task automatic apply_reset(input int length);
    @(negedge clk);
    rst_n = 1'b0;
    tr_eq_valid = 1'b0;
    cpr_eq_error = '0;
    expected_blocks.delete();
    expected_centroids.delete();
    expected_singularity.delete();
    pending_errors.delete();
    for (int s = 0; s < 1024; s++) begin
      error_expected[s]   = 1'b0;
      error_sent_cycle[s] = -1;
    end
    centroid_seen = 1'b0;
    repeat (length) @(negedge clk);
    fd_dpi_eq_reset(ctrl_eq_cfg);
    seq_next = 0;
    rst_n = 1'b1;
  endtask

  task automatic drain();
    int wait_cycles;
    wait_cycles = 0;
    while ((expected_blocks.size() != 0 || expected_centroids.size() != 0 || pending_errors.size() != 0) &&
           wait_cycles < 4000) begin
      idle_cycle();
      wait_cycles++;
    end
    check(expected_blocks.size() == 0, $sformatf(
          "%0d blocks missing at drain", expected_blocks.size()));
    check(expected_centroids.size() == 0, $sformatf(
          "%0d centroids missing at drain", expected_centroids.size()));
    check(expected_singularity.size() == 0, $sformatf(
          "%0d singularity pulses missing at drain", expected_singularity.size()));
  endtask

  // Initial XX and YY filter of the specification, coefficient units
  localparam int INITIAL_SHAPE[15] = '{
      -319, -318, 715, 392, -1555, -442, 5280, 8878, 5280, -442, -1555, 392, 715, -318, -319
  };

  function automatic int initial_output(input longint sum);
    longint rounded;
    rounded = (sum + (longint'(1) << 13)) >>> 14;
    return rounded > 2047 ? 2047 : rounded < -2048 ? -2048 : int'(rounded);
  endfunction

  // With the initial taps, output lane k is the initial low-pass of its own polarization
  function automatic bit is_initial_response(input sample_block_t previous,
                                             input sample_block_t current, input symbol_block_t out);
    for (int k = 0; k < LANES; k++) begin
      longint sum[4];
      sum = '{default: 0};
      for (int j = 0; j < 15; j++) begin
        int i;
        cplx_t x_in;
        cplx_t y_in;
        i = 2 * k + j - 13;
        x_in = (i >= 0) ? current.x[i] : previous.x[SPB+i];
        y_in = (i >= 0) ? current.y[i] : previous.y[SPB+i];
        sum[0] += longint'(INITIAL_SHAPE[j]) * longint'(x_in.re);
        sum[1] += longint'(INITIAL_SHAPE[j]) * longint'(x_in.im);
        sum[2] += longint'(INITIAL_SHAPE[j]) * longint'(y_in.re);
        sum[3] += longint'(INITIAL_SHAPE[j]) * longint'(y_in.im);
      end
      if (int'(out.x[k].re) != initial_output(sum[0]) || int'(out.x[k].im) != initial_output(sum[1]) ||
          int'(out.y[k].re) != initial_output(sum[2]) || int'(out.y[k].im) != initial_output(sum[3]))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Each mode's update delay: no tap moves before block DELAY from reset, and one moves at it
  task automatic update_delay(input eq_mode_e mode, input int delay);
    eq_cfg_t cfg;
    sample_block_t previous;
    sample_block_t block;
    int first_change;
    cfg = ctrl_eq_cfg;
    cfg.mode = mode;
    cfg.tap_init = 1'b0;
    cfg.row_exchange = 1'b0;
    cfg.freeze = 1'b0;
    ctrl_eq_cfg = cfg;
    errors_enable = (mode == EQ_DD);
    error_delay_max = 2 * DELAY_EQ_LONG;
    apply_reset(3);
    previous = '0;
    first_change = -1;
    for (int b = 0; b < delay + 4; b++) begin
      random_idle();
      block = channel_block();
      send_block(block, 1'b0);
      if (first_change < 0 && !is_initial_response(previous, block, expected_blocks[$].block))
        first_change = b;
      previous = block;
    end
    check(first_change == delay, $sformatf(
          "%s: first tap move at block %0d, expected %0d", mode.name(), first_change, delay));
    drain();
  endtask

  // Every mode change in both directions, with idle cycles and long gaps around each marker and
  // decision errors sent for every block, so that late DD errors meet blocks of other modes
  task automatic mode_tour(inout eq_cfg_t cfg);
    eq_mode_e tour[$];
    int discarded_before;
    int long_before;
    int short_before;
    tour = '{EQ_RDE, EQ_DD, EQ_RDE, EQ_CMA, EQ_DD, EQ_CMA, EQ_RDE, EQ_DD, EQ_DD, EQ_CMA, EQ_DD};
    discarded_before = fd_dpi_eq_count(10);
    long_before = fd_dpi_eq_count(1);
    short_before = fd_dpi_eq_count(0);
    errors_enable = 1'b1;
    error_delay_max = DELAY_EQ_LONG;
    idle_percent = 50;
    long_gap_percent = 2;
    foreach (tour[i]) begin
      cfg.mode = tour[i];
      commit(cfg);
      // The DD visit at index 8 repeats the mode, and index 9 leaves DD after only a few blocks
      if (i == 8) traffic(DELAY_EQ_LONG / 2);
      else if (i == 9) traffic(20);
      else traffic(DELAY_EQ_LONG + 40);
    end

    // Leave DD for the reserved mode and come back inside one long delay
    cfg.mode = eq_mode_e'(2'd3);
    commit(cfg);
    traffic(30);
    cfg.mode = EQ_DD;
    commit(cfg);
    traffic(DELAY_EQ_LONG + 40);
    idle_percent = 20;
    long_gap_percent = 0;
    $display("mode tour: %0d DD gradients discarded on leaving DD, %0d long and %0d short steps",
             fd_dpi_eq_count(10) - discarded_before, fd_dpi_eq_count(1) - long_before,
             fd_dpi_eq_count(0) - short_before);
    check(fd_dpi_eq_count(10) - discarded_before > 4 * DELAY_EQ_LONG / 2, $sformatf(
          "DD gradients in flight are discarded when the mode leaves DD (%0d)",
          fd_dpi_eq_count(10) - discarded_before));
    check(fd_dpi_eq_count(1) > long_before && fd_dpi_eq_count(0) > short_before,
          "both kinds of step taken in the tour");
  endtask

  initial begin
    eq_cfg_t cfg;
    real modulus_start;
    real modulus_end;
    int reloads_before;
    int x_shifts_before;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    seq_next = 0;
    idle_percent = 20;
    long_gap_percent = 0;
    errors_enable = 1'b0;
    error_delay_max = 20;
    modulus_enable = 1'b0;
    channel_format = 0;
    channel_aligned = 1'b0;
    gain_percent = 100;
    centre_next = 0;
    tr_eq_centre = '0;
    for (int p = 0; p < 2; p++) for (int c = 0; c < 2; c++) symbol_previous[p][c] = 1.0;
    rst_n = 1'b0;
    tr_eq_valid = 1'b0;
    tr_eq_tag = '0;
    cpr_eq_error = '0;
    check_layout();

    cfg = '0;
    cfg.mode = EQ_CMA;
    cfg.format = FMT_QPSK;
    cfg.mu_shift_cma = 5'd10;
    cfg.mu_shift_rde = 5'd10;
    cfg.mu_shift_dd = 5'd10;
    cfg.center_enable = 1'b1;
    ctrl_eq_cfg = cfg;

    // Update delay of each mode from reset, with a gain error so the gradient is not zero
    cfg.mu_shift_cma = 5'd6;
    cfg.mu_shift_rde = 5'd6;
    cfg.mu_shift_dd = 5'd6;
    ctrl_eq_cfg = cfg;
    set_jones(0.0, 0.0);
    gain_percent = 130;
    update_delay(EQ_CMA, DELAY_EQ_SHORT);
    update_delay(EQ_RDE, DELAY_EQ_SHORT);
    update_delay(EQ_DD, DELAY_EQ_LONG);

    // CMA on a rotated Jones matrix converges
    set_jones(PI / 5.0, PI / 3.0);
    gain_percent = 80;
    cfg.mode = EQ_CMA;
    cfg.mu_shift_cma = 5'd8;
    ctrl_eq_cfg = cfg;
    errors_enable = 1'b0;
    apply_reset(3);
    modulus_sum = 0.0;
    modulus_count = 0;
    modulus_enable = 1'b1;
    traffic(60);
    drain();
    modulus_start = modulus_sum / real'(modulus_count);
    traffic(1500);
    modulus_sum   = 0.0;
    modulus_count = 0;
    traffic(100);
    drain();
    modulus_end = modulus_sum / real'(modulus_count);
    modulus_enable = 1'b0;
    $display("CMA modulus error %0.4f at the start, %0.4f after convergence", modulus_start,
             modulus_end);
    check(modulus_end < 0.5 * modulus_start, "CMA reduces the modulus error by half");
    check(modulus_end < 0.1, "CMA modulus error below 0.1");

    // RDE on 16QAM, then DD on QPSK with errors through long and bursty gaps
    channel_format = 1;
    cfg.mode = EQ_RDE;
    cfg.format = FMT_16QAM;
    commit(cfg);
    traffic(200);
    channel_format = 0;
    cfg.mode = EQ_DD;
    cfg.format = FMT_QPSK;
    cfg.mu_shift_dd = 5'd9;
    errors_enable = 1'b1;
    error_delay_max = DELAY_EQ_LONG;
    commit(cfg);
    long_gap_percent = 3;
    traffic(600);
    long_gap_percent = 0;

    // Freeze, then thaw with gradients still in flight
    cfg.freeze = 1'b1;
    commit(cfg);
    traffic(80);
    cfg.freeze = 1'b0;
    commit(cfg);
    traffic(80);

    // DD to CMA discards the DD gradients still in flight
    cfg.mode = EQ_CMA;
    commit(cfg);
    errors_enable = 1'b0;
    traffic(DELAY_EQ_LONG + 40);

    // Every mode change with idle cycles, then back to CMA without errors
    mode_tour(cfg);
    cfg.mode = EQ_CMA;
    commit(cfg);
    errors_enable = 1'b0;
    traffic(DELAY_EQ_LONG + 40);

    // Row exchange, tap initialization, both at once, and the reserved mode
    cfg.row_exchange = 1'b1;
    commit(cfg);
    cfg.row_exchange = 1'b0;
    traffic(40);
    cfg.tap_init = 1'b1;
    commit(cfg);
    cfg.tap_init = 1'b0;
    traffic(40);
    cfg.tap_init = 1'b1;
    cfg.row_exchange = 1'b1;
    cfg.freeze = 1'b1;
    commit(cfg);
    cfg.tap_init = 1'b0;
    cfg.row_exchange = 1'b0;
    cfg.freeze = 1'b0;
    traffic(10);
    cfg.mode = eq_mode_e'(2'd3);
    commit(cfg);
    traffic(40);
    cfg.mode = EQ_CMA;
    cfg.center_enable = 1'b0;
    commit(cfg);
    traffic(40);
    cfg.center_enable = 1'b1;
    commit(cfg);
    traffic(60);

    // Y-row shifts by whole symbols, alone and with a row exchange
    cfg.y_shift = 4'sd1;
    commit(cfg);
    traffic(20);
    cfg.y_shift = -4'sd2;
    commit(cfg);
    traffic(20);
    cfg.y_shift = 4'sd7;
    cfg.row_exchange = 1'b1;
    commit(cfg);
    cfg.y_shift = 4'sd0;
    cfg.row_exchange = 1'b0;
    traffic(20);
    cfg.tap_init = 1'b1;
    commit(cfg);
    cfg.tap_init = 1'b0;
    traffic(100);

    // A shift that would push the Y row's main tap past tap 13 moves the X row the other way:
    // the Y row goes to tap 13, the next shift of one symbol moves the X row to tap 5, and the
    // shifts back move the Y row
    x_shifts_before = fd_dpi_eq_count(11);
    cfg.y_shift = 4'sd3;
    commit(cfg);
    traffic(DELAY_EQ_SHORT + 20);
    cfg.y_shift = 4'sd1;
    commit(cfg);
    traffic(DELAY_EQ_SHORT + 20);
    cfg.y_shift = -4'sd4;
    commit(cfg);
    cfg.y_shift = 4'sd0;
    traffic(DELAY_EQ_SHORT + 20);
    check(fd_dpi_eq_count(11) == x_shifts_before + 1, $sformatf(
          "one Y-row shift moved the X row, model counted %0d",
          fd_dpi_eq_count(11) - x_shifts_before));
    cfg.tap_init = 1'b1;
    commit(cfg);
    cfg.tap_init = 1'b0;
    traffic(100);

    // Reload commands as control issues them for a same-header report, alone and after a
    // tap init on the same block, each landing DELAY_EQ_SHORT blocks after its marker
    reloads_before = fd_dpi_eq_count(5);
    cfg.y_reload = 1'b1;
    commit(cfg);
    cfg.y_reload = 1'b0;
    traffic(DELAY_EQ_SHORT + 20);
    cfg.tap_init = 1'b1;
    cfg.y_reload = 1'b1;
    commit(cfg);
    cfg.tap_init = 1'b0;
    cfg.y_reload = 1'b0;
    traffic(DELAY_EQ_SHORT + 20);
    check(fd_dpi_eq_count(5) == reloads_before + 2, $sformatf(
          "two commanded reloads, model counted %0d", fd_dpi_eq_count(5) - reloads_before));

    // Centering steps alone both ways, with freeze, on marked blocks with each command, inside a
    // reload's window, on its due block and on its marked block, two in one window, and in DD
    // with long gradients in flight
    centre_step(-1, DELAY_EQ_SHORT + 20);
    centre_step(1, DELAY_EQ_SHORT + 20);
    cfg.freeze = 1'b1;
    commit(cfg);
    traffic(10);
    centre_step(1, 20);
    cfg.freeze = 1'b0;
    centre_commit(-1, cfg, DELAY_EQ_SHORT + 20);
    cfg.freeze = 1'b1;
    centre_commit(1, cfg, 20);
    cfg.freeze = 1'b0;
    commit(cfg);
    traffic(DELAY_EQ_SHORT + 20);
    cfg.row_exchange = 1'b1;
    centre_commit(-1, cfg, DELAY_EQ_SHORT + 20);
    cfg.row_exchange = 1'b0;
    cfg.y_shift = 4'sd1;
    centre_commit(1, cfg, DELAY_EQ_SHORT + 20);
    cfg.y_shift = -4'sd1;
    centre_commit(-1, cfg, DELAY_EQ_SHORT + 20);
    cfg.y_shift = 4'sd0;
    cfg.tap_init = 1'b1;
    centre_commit(-1, cfg, DELAY_EQ_SHORT + 20);
    cfg.tap_init = 1'b0;
    traffic(100);
    reloads_before = fd_dpi_eq_count(9);
    cfg.y_reload = 1'b1;
    commit(cfg);
    cfg.y_reload = 1'b0;
    traffic(5);
    centre_step(1, DELAY_EQ_SHORT + 20);
    cfg.y_reload = 1'b1;
    commit(cfg);
    cfg.y_reload = 1'b0;
    traffic(DELAY_EQ_SHORT - 1);
    centre_step(-1, DELAY_EQ_SHORT + 20);
    cfg.y_reload = 1'b1;
    centre_commit(1, cfg, DELAY_EQ_SHORT + 20);
    cfg.y_reload = 1'b0;
    cfg.y_reload = 1'b1;
    commit(cfg);
    cfg.y_reload = 1'b0;
    traffic(3);
    centre_step(-1, 5);
    centre_step(1, DELAY_EQ_SHORT + 20);
    check(fd_dpi_eq_count(9) == reloads_before + 3, $sformatf(
          "three reloads after a centering step, model counted %0d",
          fd_dpi_eq_count(9) - reloads_before));
    cfg.mode = EQ_DD;
    errors_enable = 1'b1;
    commit(cfg);
    traffic(DELAY_EQ_LONG + 10);
    centre_step(1, DELAY_EQ_LONG + 20);
    centre_step(-1, DELAY_EQ_LONG + 20);
    cfg.mode = EQ_CMA;
    commit(cfg);
    errors_enable = 1'b0;
    traffic(DELAY_EQ_LONG + 20);
    $display("centering steps %0d, gradient steps dropped across them %0d",
             fd_dpi_eq_count(7), fd_dpi_eq_count(8));
    check(fd_dpi_eq_count(7) == 16, $sformatf("16 centering steps, model counted %0d",
                                              fd_dpi_eq_count(7)));
    check(fd_dpi_eq_count(8) > 0, "gradients that span a centering step are dropped");

    // Singularity guard: both inputs carry one polarization, then a reload of the Y row
    cfg.guard_enable = 1'b1;
    cfg.guard_threshold = 16'd40000;
    cfg.guard_blocks = 8'd3;
    commit(cfg);
    traffic(100);
    channel_aligned = 1'b1;
    traffic(150);
    cfg.guard_blocks = 8'd0;
    commit(cfg);
    traffic(60);
    channel_aligned  = 1'b0;
    cfg.guard_enable = 1'b0;
    commit(cfg);
    traffic(40);
    $display("guard triggers %0d, reloads %0d, blocks with commands %0d", fd_dpi_eq_count(4),
             fd_dpi_eq_count(5), fd_dpi_eq_count(6));
    check(fd_dpi_eq_count(4) > 1, "singularity guard triggers");
    check(fd_dpi_eq_count(5) > 1, "Y row reloads");

    // Reset in mid-traffic with errors and gradients in flight
    cfg.mode = EQ_DD;
    errors_enable = 1'b1;
    commit(cfg);
    traffic(30);
    centre_step(-1, 5);
    apply_reset(2);
    centre_next = 1;
    traffic(DELAY_EQ_LONG + 60);
    drain();

    check(blocks_out > 2500, $sformatf("%0d blocks compared", blocks_out));
    check(singularities_out > 1, $sformatf("%0d singularity pulses compared", singularities_out));
    check(fd_dpi_eq_count(1) > 200, $sformatf("%0d long steps taken", fd_dpi_eq_count(1)));
    check(fd_dpi_eq_count(0) > 1000, $sformatf("%0d short steps taken", fd_dpi_eq_count(0)));
    $display("errors sent %0d, long steps %0d, short steps %0d, errors of other modes %0d",
             errors_sent, fd_dpi_eq_count(1), fd_dpi_eq_count(0), fd_dpi_eq_count(2));
    finish_report();
  end
endmodule
