// Tap centering through timing recovery and the equalizer in a closed loop, against both
// reference models: the taps start three symbols late and the centroid pulls them back
module tb_centering;
  import fd_pkg::*;
  import fd_model_dpi_pkg::*;

  localparam longint WATCHDOG_CYCLES = 4000000;
  localparam real PI = 3.14159265358979323846;
  localparam real TONE_AMPLITUDE = 4194304.0;
  localparam real SCALE = 512.0;
  localparam real SYMBOL_UNITS = 131072.0;
  localparam int SHIFT_SYMBOLS = 3;
  localparam int CENTROID_SYMBOL = 32;

  // Model counters of timing recovery
  localparam int COUNT_DROPS = 0;
  localparam int COUNT_ACCUMULATOR = 6;
  localparam int COUNT_MARKER_PENDING = 10;

  `include "fd_tb_clock.svh"

  logic cdc_tr_valid;
  sample_block_t cdc_tr_block;
  block_tag_t cdc_tr_tag;
  tone_fb_t cdc_tr_tone;
  tr_cfg_t ctrl_tr_cfg;
  eq_cfg_t ctrl_eq_cfg;
  logic tr_eq_valid;
  sample_block_t tr_eq_block;
  block_tag_t tr_eq_tag;
  tr_status_t tr_ctrl_status;
  error_fb_t cpr_eq_error;
  logic eq_foe_valid;
  symbol_block_t eq_foe_block;
  block_tag_t eq_foe_tag;
  centroid_fb_t eq_tr_centroid;
  eq_status_t eq_ctrl_status;

  fd_timing u_timing (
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
      .tr_ctrl_status(tr_ctrl_status)
  );

  fd_equalizer u_equalizer (
      .clk(clk),
      .rst_n(rst_n),
      .tr_eq_valid(tr_eq_valid),
      .tr_eq_block(tr_eq_block),
      .tr_eq_tag(tr_eq_tag),
      .cpr_eq_error(cpr_eq_error),
      .ctrl_eq_cfg(ctrl_eq_cfg),
      .eq_foe_valid(eq_foe_valid),
      .eq_foe_block(eq_foe_block),
      .eq_foe_tag(eq_foe_tag),
      .eq_tr_centroid(eq_tr_centroid),
      .eq_ctrl_status(eq_ctrl_status)
  );

  typedef struct {
    sample_block_t block;
    block_tag_t tag;
  } expected_samples_t;

  typedef struct {
    symbol_block_t block;
    block_tag_t tag;
  } expected_symbols_t;

  expected_samples_t expected_samples[$];
  expected_symbols_t expected_symbols[$];
  centroid_fb_t expected_centroids[$];
  int seed;
  int seq_in;
  int samples_out;
  int symbols_out;
  int centroids_out;
  logic signed [7:0] centroid_now;
  real previous_re[2];
  real previous_im[2];
  real jones_theta;

  // Monitors of both units
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (tr_eq_valid === 1'b1) begin
        if (expected_samples.size() == 0) begin
          check(1'b0, "timing output without an emit in the model");
        end else begin
          expected_samples_t expected;
          expected = expected_samples.pop_front();
          check(tr_eq_block == expected.block && tr_eq_tag == expected.tag, $sformatf(
                "timing output seq %0d bit-exact", expected.tag.seq));
          samples_out++;
        end
      end
      if (eq_foe_valid === 1'b1) begin
        if (expected_symbols.size() == 0) begin
          check(1'b0, "equalizer output without a block in the model");
        end else begin
          expected_symbols_t expected;
          expected = expected_symbols.pop_front();
          check(eq_foe_block == expected.block && eq_foe_tag == expected.tag, $sformatf(
                "equalizer output seq %0d bit-exact", expected.tag.seq));
          symbols_out++;
        end
      end
      if (eq_tr_centroid.valid === 1'b1) begin
        if (expected_centroids.size() == 0) begin
          check(1'b0, "centroid without a block in the model");
        end else begin
          centroid_fb_t expected;
          expected = expected_centroids.pop_front();
          check(eq_tr_centroid == expected, $sformatf(
                "centroid seq %0d: expected %0d, seen %0d", expected.seq, expected.offset,
                eq_tr_centroid.offset));
          centroid_now = eq_tr_centroid.offset;
          centroids_out++;
        end
      end
      check(eq_ctrl_status.singularity !== 1'b1, "no singularity pulse with the guard off");
    end
  end

  function automatic comp_t to_component(input real value);
    int level_int;
    level_int = int'($floor(value + 0.5));
    if (level_int > 2047) level_int = 2047;
    if (level_int < -2048) level_int = -2048;
    return comp_t'(level_int);
  endfunction

  // QPSK on both polarizations at two samples per symbol through a rotation, the odd samples
  // halfway between symbols
  function automatic sample_block_t channel_block();
    sample_block_t block;
    for (int k = 0; k < LANES; k++) begin
      real symbol_re[2];
      real symbol_im[2];
      real sample_re[2][2];
      real sample_im[2][2];
      for (int p = 0; p < 2; p++) begin
        symbol_re[p] = $urandom_range(1) == 0 ? -1.0 : 1.0;
        symbol_im[p] = $urandom_range(1) == 0 ? -1.0 : 1.0;
        sample_re[0][p] = previous_re[p];
        sample_im[0][p] = previous_im[p];
        sample_re[1][p] = 0.5 * (previous_re[p] + symbol_re[p]);
        sample_im[1][p] = 0.5 * (previous_im[p] + symbol_im[p]);
        previous_re[p] = symbol_re[p];
        previous_im[p] = symbol_im[p];
      end
      for (int h = 0; h < 2; h++) begin
        block.x[2*k+h].re = to_component(SCALE * ($cos(jones_theta) * sample_re[h][0]
                                                  - $sin(jones_theta) * sample_re[h][1]));
        block.x[2*k+h].im = to_component(SCALE * ($cos(jones_theta) * sample_im[h][0]
                                                  - $sin(jones_theta) * sample_im[h][1]));
        block.y[2*k+h].re = to_component(SCALE * ($sin(jones_theta) * sample_re[h][0]
                                                  + $cos(jones_theta) * sample_re[h][1]));
        block.y[2*k+h].im = to_component(SCALE * ($sin(jones_theta) * sample_im[h][0]
                                                  + $cos(jones_theta) * sample_im[h][1]));
      end
    end
    return block;
  endfunction

  // The clock tone of a fixed sampling phase of zero: a unitary mix with determinant 1
  function automatic tone_fb_t tone_for(input int seq);
    tone_fb_t tone;
    tone.valid = 1'b1;
    tone.seq = SEQ_W'(seq);
    tone.xx.re = 32'(longint'($floor(TONE_AMPLITUDE * 0.8 + 0.5)));
    tone.xx.im = 32'(longint'($floor(TONE_AMPLITUDE * 0.36 + 0.5)));
    tone.xy.re = 32'(longint'($floor(TONE_AMPLITUDE * 0.48 + 0.5)));
    tone.xy.im = '0;
    tone.yx.re = -32'(longint'($floor(TONE_AMPLITUDE * 0.48 + 0.5)));
    tone.yx.im = '0;
    tone.yy.re = 32'(longint'($floor(TONE_AMPLITUDE * 0.8 + 0.5)));
    tone.yy.im = -32'(longint'($floor(TONE_AMPLITUDE * 0.36 + 0.5)));
    return tone;
  endfunction

  // An emitted timing block goes through the equalizer model, whose centroid goes back
  task automatic chain_model_output();
    expected_samples_t samples;
    expected_symbols_t symbols;
    centroid_fb_t centroid;
    bit [31:0] out_tag;
    fd_dpi_tr_output(samples.block, out_tag);
    samples.tag = block_tag_t'(out_tag[$bits(block_tag_t)-1:0]);
    expected_samples.push_back(samples);
    fd_dpi_eq_block(ctrl_eq_cfg, samples.block, int'(samples.tag), symbols.block, out_tag,
                    centroid);
    symbols.tag = block_tag_t'(out_tag[$bits(block_tag_t)-1:0]);
    expected_symbols.push_back(symbols);
    expected_centroids.push_back(centroid);
    fd_dpi_tr_centroid(centroid);
  endtask

  task automatic idle_cycle();
    @(negedge clk);
    cdc_tr_valid = 1'b0;
    cdc_tr_block = 'x;
    cdc_tr_tone = '0;
    if (fd_dpi_tr_idle() != 0) chain_model_output();
  endtask

  task automatic send_block(input bit commit);
    sample_block_t block;
    block = channel_block();
    @(negedge clk);
    cdc_tr_valid = 1'b1;
    cdc_tr_block = block;
    cdc_tr_tag.seq = SEQ_W'(seq_in);
    cdc_tr_tag.commit = commit;
    cdc_tr_tag.drop = 1'b0;
    cdc_tr_tone = tone_for(seq_in);
    fd_dpi_tr_tone(cdc_tr_tone);
    if (fd_dpi_tr_block(ctrl_tr_cfg, block, int'(cdc_tr_tag)) != 0) chain_model_output();
    seq_in = (seq_in + 1) % 1024;
  endtask

  // One idle cycle in about every 50, more than the transmitter needs at zero offset
  task automatic traffic(input int blocks);
    repeat (blocks) begin
      if ($urandom_range(49) == 0) idle_cycle();
      send_block(1'b0);
    end
  endtask

  // Both configurations change together ahead of the marker, far from the previous one
  task automatic commit(input tr_cfg_t tr_cfg, input eq_cfg_t eq_cfg);
    int waited;
    waited = 0;
    while (fd_dpi_tr_count(COUNT_MARKER_PENDING) != 0 && waited < 100) begin
      send_block(1'b0);
      waited++;
    end
    traffic(40);
    ctrl_tr_cfg = tr_cfg;
    ctrl_eq_cfg = eq_cfg;
    send_block(1'b1);
    traffic(40);
  endtask

  task automatic drain();
    int wait_cycles;
    wait_cycles = 0;
    while ((expected_samples.size() != 0 || expected_symbols.size() != 0
            || expected_centroids.size() != 0) && wait_cycles < 400) begin
      idle_cycle();
      wait_cycles++;
    end
    check(expected_samples.size() == 0 && expected_symbols.size() == 0
          && expected_centroids.size() == 0, "every model output seen at drain");
  endtask

  function automatic real accumulator_symbols();
    return real'(fd_dpi_tr_count(COUNT_ACCUMULATOR)) / SYMBOL_UNITS;
  endfunction

  initial begin
    tr_cfg_t tr_cfg;
    eq_cfg_t eq_cfg;
    real start_accumulator;
    real end_accumulator;
    real least_accumulator;
    int start_centroid;
    int centroid_sum;
    int centroid_count;
    int settle_blocks;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("settle=%d", settle_blocks)) settle_blocks = 4000;
    void'($urandom(seed));
    cycle = 0;
    seq_in = 0;
    samples_out = 0;
    symbols_out = 0;
    centroids_out = 0;
    centroid_now = '0;
    jones_theta = PI / 7.0;
    for (int p = 0; p < 2; p++) begin
      previous_re[p] = 1.0;
      previous_im[p] = 1.0;
    end
    rst_n = 1'b0;
    cdc_tr_valid = 1'b0;
    cdc_tr_tag = '0;
    cdc_tr_tone = '0;
    cpr_eq_error = '0;
    check_layout();

    // Reset gains and step sizes, loop on, centroid feedback off, guard off
    tr_cfg = '0;
    tr_cfg.loop_enable = 1'b1;
    tr_cfg.kp_shift_acq = 5'd3;
    tr_cfg.ki_shift_acq = 5'd8;
    tr_cfg.kp_shift_trk = 5'd5;
    tr_cfg.ki_shift_trk = 5'd12;
    eq_cfg = '0;
    eq_cfg.mode = EQ_CMA;
    eq_cfg.format = FMT_QPSK;
    eq_cfg.mu_shift_cma = 5'd7;
    eq_cfg.mu_shift_rde = 5'd7;
    eq_cfg.mu_shift_dd = 5'd8;
    eq_cfg.center_enable = 1'b1;
    ctrl_tr_cfg = tr_cfg;
    ctrl_eq_cfg = eq_cfg;
    repeat (3) @(negedge clk);
    fd_dpi_tr_reset(ctrl_tr_cfg);
    fd_dpi_eq_reset(ctrl_eq_cfg);
    rst_n = 1'b1;

    // CMA converges around the centre with the loop on the tone
    traffic(1500);
    drain();
    $display("converged: accumulator %0.4f symbol, centroid %0d", accumulator_symbols(),
             centroid_now);
    check(centroid_now >= -8 && centroid_now <= 8, $sformatf(
          "taps converge within a quarter symbol of the centre (%0d)", centroid_now));

    // Both rows three symbols later: exchange, shift Y, exchange back, shift Y
    eq_cfg.row_exchange = 1'b1;
    commit(tr_cfg, eq_cfg);
    eq_cfg.row_exchange = 1'b0;
    eq_cfg.y_shift = 4'(SHIFT_SYMBOLS);
    commit(tr_cfg, eq_cfg);
    eq_cfg.y_shift = '0;
    eq_cfg.row_exchange = 1'b1;
    commit(tr_cfg, eq_cfg);
    eq_cfg.row_exchange = 1'b0;
    eq_cfg.y_shift = 4'(SHIFT_SYMBOLS);
    commit(tr_cfg, eq_cfg);
    eq_cfg.y_shift = '0;
    commit(tr_cfg, eq_cfg);
    traffic(200);
    drain();
    start_accumulator = accumulator_symbols();
    start_centroid = int'(centroid_now);
    $display("taps shifted: accumulator %0.4f symbol, centroid %0d", start_accumulator,
             start_centroid);
    check(start_centroid > (SHIFT_SYMBOLS * CENTROID_SYMBOL) / 2, $sformatf(
          "taps start about %0d symbols late (centroid %0d)", SHIFT_SYMBOLS, start_centroid));

    // Centroid feedback on in the tracking gear: a late centroid lowers the accumulator
    tr_cfg.track = 1'b1;
    tr_cfg.centroid_enable = 1'b1;
    commit(tr_cfg, eq_cfg);
    least_accumulator = start_accumulator;
    centroid_sum = 0;
    centroid_count = 0;
    for (int chunk = 0; chunk < settle_blocks / 100; chunk++) begin
      traffic(100);
      if (accumulator_symbols() < least_accumulator) least_accumulator = accumulator_symbols();
      if (chunk % 5 == 0)
        $display("block %0d: accumulator %0.4f symbol, centroid %0d", chunk * 100,
                 accumulator_symbols(), centroid_now);
      if (chunk >= settle_blocks / 100 - 10) begin
        centroid_sum += int'(centroid_now);
        centroid_count++;
      end
    end
    drain();
    end_accumulator = accumulator_symbols();
    $display(
        "centering: accumulator moved %0.4f symbol (least %0.4f), centroid %0d at the start and %0.2f at the end",
        end_accumulator - start_accumulator, least_accumulator - start_accumulator,
        start_centroid, real'(centroid_sum) / real'(centroid_count));
    check(least_accumulator < start_accumulator - 0.5, $sformatf(
          "a late centroid lowers the accumulator (by %0.4f symbol at most)",
          start_accumulator - least_accumulator));
    check(end_accumulator - start_accumulator < -(real'(SHIFT_SYMBOLS) - 0.5)
          && end_accumulator - start_accumulator > -(real'(SHIFT_SYMBOLS) + 0.5), $sformatf(
          "the accumulator settles %0d symbols earlier (moved %0.4f)", SHIFT_SYMBOLS,
          end_accumulator - start_accumulator));
    check(centroid_sum <= 8 * centroid_count && centroid_sum >= -8 * centroid_count, $sformatf(
          "the centroid returns within a quarter symbol of the centre (mean %0.2f)",
          real'(centroid_sum) / real'(centroid_count)));
    check(fd_dpi_tr_count(COUNT_DROPS) == 0, "no repacker drop");
    $display("%0d timing blocks, %0d equalizer blocks and %0d centroids compared", samples_out,
             symbols_out, centroids_out);
    finish_report();
  end
endmodule
