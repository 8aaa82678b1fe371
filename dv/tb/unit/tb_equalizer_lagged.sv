// Lagged singularity of the equalizer against the reference model: a 45 degree rotation with one
// symbol of DGD, CMA steered onto one source on both outputs, then the guard separates them
module tb_equalizer_lagged;
  import fd_pkg::*;
  import fd_model_dpi_pkg::*;

  localparam int LATENCY_BLOCK = 9;
  localparam int LATENCY_CENTROID = 17;
  localparam int LATENCY_SINGULARITY = (LANES >= 128) ? 21 : 19;
  localparam longint WATCHDOG_CYCLES = 2000000;
  localparam int DELAYS = 16;
  localparam int LAGS = 7;
  localparam real SCALE = 512.0;

  // Phases in blocks
  localparam int BLOCKS_ONE_SOURCE = 500;
  localparam int BLOCKS_RAMP = 1500;
  localparam int BLOCKS_HOLD = 500;
  localparam int BLOCKS_GUARD = 1500;
  localparam int BLOCKS_MEASURED = 100;
  localparam int BLOCKS_TOTAL = BLOCKS_ONE_SOURCE + BLOCKS_RAMP + BLOCKS_HOLD + BLOCKS_GUARD + 40;

  `include "fd_tb_clock.svh"

  logic tr_eq_valid;
  sample_block_t tr_eq_block;
  block_tag_t tr_eq_tag;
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
      .tr_eq_centre('0),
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

  expected_t expected_blocks[$];
  longint expected_singularity[$];
  int seed;
  int seq_next;
  int blocks_out;
  int singularities_out;

  // Symbols sent on the two sources, and the outputs seen, one entry per symbol time
  real source_re[2][];
  real source_im[2][];
  real output_re[2][];
  real output_im[2][];
  int symbols_sent;
  int symbols_out;

  // Channel state: the second source's share and the last samples of both sources
  real share;
  real previous_re[2];
  real previous_im[2];
  real delayed_re[2][2];
  real delayed_im[2][2];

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
          check(eq_foe_tag == expected.tag, $sformatf(
                "tag seq %0d, seen seq %0d", expected.tag.seq, eq_foe_tag.seq));
          check(cycle - expected.cycle == longint'(LATENCY_BLOCK), $sformatf(
                "block latency %0d, expected %0d", cycle - expected.cycle, LATENCY_BLOCK));
          for (int k = 0; k < LANES; k++) begin
            output_re[0][symbols_out+k] = real'(eq_foe_block.x[k].re);
            output_im[0][symbols_out+k] = real'(eq_foe_block.x[k].im);
            output_re[1][symbols_out+k] = real'(eq_foe_block.y[k].re);
            output_im[1][symbols_out+k] = real'(eq_foe_block.y[k].im);
          end
          symbols_out += LANES;
          blocks_out++;
        end
      end
      if (eq_tr_centroid.valid === 1'b1) begin
        check(eq_tr_centroid == expected_centroid(eq_tr_centroid.seq), $sformatf(
              "centroid seq %0d", eq_tr_centroid.seq));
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

  // Centroids are kept by seq until the port shows them
  centroid_fb_t centroids[1024];
  longint centroid_cycle[1024];

  function automatic centroid_fb_t expected_centroid(input logic [SEQ_W-1:0] seq);
    check(cycle - centroid_cycle[seq] == longint'(LATENCY_CENTROID), $sformatf(
          "centroid latency %0d, expected %0d", cycle - centroid_cycle[seq], LATENCY_CENTROID));
    return centroids[seq];
  endfunction

  function automatic comp_t to_component(input real value);
    int level_int;
    level_int = int'($floor(value + 0.5));
    if (level_int > 2047) level_int = 2047;
    if (level_int < -2048) level_int = -2048;
    return comp_t'(level_int);
  endfunction

  // rx = (a + e b) / n and ry = (a - e b) / n one symbol later, at two samples per symbol with
  // the odd samples halfway between symbols. With e = 1 this is a 45 degree rotation followed by
  // one symbol of DGD on the rotated axes.
  function automatic sample_block_t channel_block();
    sample_block_t block;
    real norm;
    norm = $sqrt(1.0 + share * share);
    for (int k = 0; k < LANES; k++) begin
      real symbol_re[2];
      real symbol_im[2];
      real sample_re[2][2];
      real sample_im[2][2];
      for (int s = 0; s < 2; s++) begin
        symbol_re[s] = $urandom_range(1) == 0 ? -1.0 : 1.0;
        symbol_im[s] = $urandom_range(1) == 0 ? -1.0 : 1.0;
        source_re[s][symbols_sent] = previous_re[s];
        source_im[s][symbols_sent] = previous_im[s];
        sample_re[0][s] = previous_re[s];
        sample_im[0][s] = previous_im[s];
        sample_re[1][s] = 0.5 * (previous_re[s] + symbol_re[s]);
        sample_im[1][s] = 0.5 * (previous_im[s] + symbol_im[s]);
        previous_re[s] = symbol_re[s];
        previous_im[s] = symbol_im[s];
      end
      symbols_sent++;
      for (int h = 0; h < 2; h++) begin
        block.x[2*k+h].re = to_component(SCALE * (sample_re[h][0] + share * sample_re[h][1]) / norm);
        block.x[2*k+h].im = to_component(SCALE * (sample_im[h][0] + share * sample_im[h][1]) / norm);
        block.y[2*k+h].re = to_component(
            SCALE * (delayed_re[h][0] - share * delayed_re[h][1]) / norm);
        block.y[2*k+h].im = to_component(
            SCALE * (delayed_im[h][0] - share * delayed_im[h][1]) / norm);
        for (int s = 0; s < 2; s++) begin
          delayed_re[h][s] = sample_re[h][s];
          delayed_im[h][s] = sample_im[h][s];
        end
      end
    end
    return block;
  endfunction

  task automatic send_block(input sample_block_t block, input bit commit);
    expected_t expected;
    bit [31:0] out_tag;
    @(negedge clk);
    tr_eq_valid = 1'b1;
    tr_eq_block = block;
    tr_eq_tag.seq = SEQ_W'(seq_next);
    tr_eq_tag.commit = commit;
    tr_eq_tag.drop = 1'b0;
    fd_dpi_eq_block(ctrl_eq_cfg, block, int'(tr_eq_tag), '0, expected.block, out_tag,
                    expected.centroid);
    expected.tag   = block_tag_t'(out_tag[$bits(block_tag_t)-1:0]);
    expected.cycle = cycle;
    expected_blocks.push_back(expected);
    centroids[seq_next] = expected.centroid;
    centroid_cycle[seq_next] = cycle;
    if (fd_dpi_eq_count(3) != 0) expected_singularity.push_back(cycle);
    seq_next = (seq_next + 1) % 1024;
  endtask

  task automatic idle_cycle();
    @(negedge clk);
    tr_eq_valid = 1'b0;
    tr_eq_block = 'x;
  endtask

  task automatic traffic(input int blocks, input real share_from, input real share_to);
    for (int b = 0; b < blocks; b++) begin
      share = share_from + (share_to - share_from) * real'(b + 1) / real'(blocks);
      if ($urandom_range(4) == 0) idle_cycle();
      send_block(channel_block(), 1'b0);
    end
  endtask

  task automatic commit(input eq_cfg_t cfg);
    ctrl_eq_cfg = cfg;
    repeat (int'($urandom_range(20))) send_block(channel_block(), 1'b0);
    send_block(channel_block(), 1'b1);
  endtask

  task automatic drain();
    int wait_cycles;
    wait_cycles = 0;
    while ((expected_blocks.size() != 0 || expected_singularity.size() != 0) && wait_cycles < 400) begin
      idle_cycle();
      wait_cycles++;
    end
    repeat (30) idle_cycle();
    check(expected_blocks.size() == 0, $sformatf(
          "%0d blocks missing at drain", expected_blocks.size()));
    check(expected_singularity.size() == 0, $sformatf(
          "%0d singularity pulses missing at drain", expected_singularity.size()));
  endtask

  // Squared normalized correlation of output p with source s at delay d over the last symbols
  function automatic real source_match(input int p, input int s, input int d, input int symbols);
    real c_re;
    real c_im;
    real power_z;
    real power_s;
    c_re = 0.0;
    c_im = 0.0;
    power_z = 0.0;
    power_s = 0.0;
    for (int m = symbols_out - symbols; m < symbols_out; m++) begin
      c_re += output_re[p][m] * source_re[s][m-d] + output_im[p][m] * source_im[s][m-d];
      c_im += output_im[p][m] * source_re[s][m-d] - output_re[p][m] * source_im[s][m-d];
      power_z += output_re[p][m] ** 2 + output_im[p][m] ** 2;
      power_s += source_re[s][m-d] ** 2 + source_im[s][m-d] ** 2;
    end
    if (power_z == 0.0 || power_s == 0.0) return 0.0;
    return (c_re * c_re + c_im * c_im) / (power_z * power_s);
  endfunction

  // The source and delay that output p carries best
  function automatic void classify(input int p, input int symbols, output int source,
                                   output int delay, output real match);
    source = -1;
    delay = -1;
    match = 0.0;
    for (int s = 0; s < 2; s++) begin
      for (int d = 0; d < DELAYS; d++) begin
        real value;
        value = source_match(p, s, d, symbols);
        if (value > match) begin
          match = value;
          source = s;
          delay = d;
        end
      end
    end
  endfunction

  // Squared normalized cross-correlation of the outputs at one lag, as the guard measures it
  function automatic real cross_correlation(input int lag, input int symbols);
    real c_re;
    real c_im;
    real power_x;
    real power_y;
    c_re = 0.0;
    c_im = 0.0;
    power_x = 0.0;
    power_y = 0.0;
    for (int m = symbols_out - symbols; m < symbols_out - LAGS; m++) begin
      c_re += output_re[0][m] * output_re[1][m+lag] + output_im[0][m] * output_im[1][m+lag];
      c_im += output_im[0][m] * output_re[1][m+lag] - output_re[0][m] * output_im[1][m+lag];
      power_x += output_re[0][m] ** 2 + output_im[0][m] ** 2;
      power_y += output_re[1][m+lag] ** 2 + output_im[1][m+lag] ** 2;
    end
    if (power_x == 0.0 || power_y == 0.0) return 0.0;
    return (c_re * c_re + c_im * c_im) / (power_x * power_y);
  endfunction

  // Sources of both outputs and their cross-correlation over the last measured blocks
  task automatic measure(input string name, output int source_x, output int source_y,
                         output int delay_x, output int delay_y, output real match_x,
                         output real match_y, output real lag_zero, output real lag_worst,
                         output int lag_at);
    int symbols;
    symbols = BLOCKS_MEASURED * LANES;
    classify(0, symbols, source_x, delay_x, match_x);
    classify(1, symbols, source_y, delay_y, match_y);
    lag_zero = cross_correlation(0, symbols);
    lag_worst = 0.0;
    lag_at = 0;
    for (int lag = -LAGS; lag <= LAGS; lag++) begin
      real value;
      value = cross_correlation(lag, symbols);
      if (value > lag_worst) begin
        lag_worst = value;
        lag_at = lag;
      end
    end
    $display(
        "%s: X carries source %0d at delay %0d (%0.3f), Y carries source %0d at delay %0d (%0.3f), cross-correlation %0.4f at lag 0 and %0.4f at lag %0d",
        name, source_x, delay_x, match_x, source_y, delay_y, match_y, lag_zero, lag_worst, lag_at);
  endtask

  initial begin
    eq_cfg_t cfg;
    real threshold;
    int source_x;
    int source_y;
    int delay_x;
    int delay_y;
    real match_x;
    real match_y;
    real lag_zero;
    real lag_worst;
    int lag_at;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    seq_next = 0;
    blocks_out = 0;
    singularities_out = 0;
    symbols_sent = DELAYS;
    symbols_out = DELAYS;
    for (int p = 0; p < 2; p++) begin
      source_re[p] = new[BLOCKS_TOTAL * LANES + DELAYS];
      source_im[p] = new[BLOCKS_TOTAL * LANES + DELAYS];
      output_re[p] = new[BLOCKS_TOTAL * LANES + DELAYS];
      output_im[p] = new[BLOCKS_TOTAL * LANES + DELAYS];
      previous_re[p] = 1.0;
      previous_im[p] = 1.0;
      for (int h = 0; h < 2; h++) begin
        delayed_re[h][p] = 0.0;
        delayed_im[h][p] = 0.0;
      end
    end
    share = 0.0;
    rst_n = 1'b0;
    tr_eq_valid = 1'b0;
    tr_eq_tag = '0;
    cpr_eq_error = '0;
    check_layout();

    cfg = '0;
    cfg.mode = EQ_CMA;
    cfg.format = FMT_QPSK;
    cfg.mu_shift_cma = 5'd8;
    cfg.mu_shift_rde = 5'd8;
    cfg.mu_shift_dd = 5'd8;
    cfg.center_enable = 1'b1;
    cfg.guard_enable = 1'b0;
    cfg.guard_threshold = 16'd40000;
    cfg.guard_blocks = 8'd3;
    threshold = real'(cfg.guard_threshold) / 65536.0;
    ctrl_eq_cfg = cfg;
    repeat (3) @(negedge clk);
    fd_dpi_eq_reset(ctrl_eq_cfg);
    rst_n = 1'b1;

    // Both outputs learn the first source while the second is silent, and keep it while the
    // second source fades in, because each output follows the nearest constant-modulus solution
    traffic(BLOCKS_ONE_SOURCE, 0.0, 0.0);
    traffic(BLOCKS_RAMP, 0.0, 1.0);
    traffic(BLOCKS_HOLD, 1.0, 1.0);
    drain();
    measure("guard off", source_x, source_y, delay_x, delay_y, match_x, match_y, lag_zero,
            lag_worst, lag_at);
    check(source_x == source_y && match_x > 0.5 && match_y > 0.5, $sformatf(
          "stimulus: both outputs carry one source (%0d and %0d)", source_x, source_y));
    check(delay_x != delay_y, $sformatf(
          "stimulus: the outputs carry it at different delays (%0d and %0d)", delay_x, delay_y));
    check(lag_zero < threshold, $sformatf(
          "stimulus: the lag-0 correlation %0.4f stays below the threshold %0.4f", lag_zero,
          threshold));
    check(lag_worst > threshold, $sformatf(
          "stimulus: the correlation at lag %0d (%0.4f) is above the threshold", lag_at,
          lag_worst));
    check(singularities_out == 0, "no guard pulse while the guard is off");

    // With the guard on, the lagged case triggers a reload that separates the outputs
    cfg.guard_enable = 1'b1;
    commit(cfg);
    traffic(BLOCKS_GUARD, 1.0, 1.0);
    drain();
    measure("guard on", source_x, source_y, delay_x, delay_y, match_x, match_y, lag_zero,
            lag_worst, lag_at);
    $display("guard triggers %0d, reloads %0d, singularity pulses compared %0d, blocks %0d",
             fd_dpi_eq_count(4), fd_dpi_eq_count(5), singularities_out, blocks_out);
    check(singularities_out > 0, $sformatf("%0d singularity pulses", singularities_out));
    check(fd_dpi_eq_count(5) > 0, $sformatf("%0d reloads of the Y row", fd_dpi_eq_count(5)));
    check(source_x != source_y && match_x > 0.5 && match_y > 0.5, $sformatf(
          "outputs separate onto sources %0d and %0d", source_x, source_y));
    check(lag_worst < threshold, $sformatf(
          "cross-correlation below the threshold at every lag (%0.4f at lag %0d)", lag_worst,
          lag_at));
    finish_report();
  end
endmodule
