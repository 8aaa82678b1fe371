// Tap centering through timing recovery and the equalizer in a closed loop, against both
// reference models: the taps start three symbols late, and later three symbols early with the
// equalizer frozen, and whole-symbol steps bring them back without losing or repeating a symbol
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

  // Centering rule of the timing specification: no step inside the threshold, steps 512 input
  // blocks apart. Three steps are done 1024 blocks after the first, which comes within about
  // DELAY_CENTROID + 16 blocks of the enabling commit, so the taps must be centred 1200 blocks
  // after it.
  localparam int CENTRE_THRESHOLD = 24;
  localparam int STEP_SPACING = 512;
  localparam int CENTRE_BLOCKS = 1200;
  localparam int SETTLE_BLOCKS = 1500;

  // Symbol accounting: lags searched and the least ratio of the best match to the next
  localparam int LAG_RANGE = 64;
  localparam real MATCH_RATIO = 4.0;

  // Model counters of timing recovery and the equalizer
  localparam int COUNT_DROPS = 0;
  localparam int COUNT_ACCUMULATOR = 6;
  localparam int COUNT_MARKER_PENDING = 10;
  localparam int COUNT_CENTRE_UP = 16;
  localparam int COUNT_CENTRE_DOWN = 17;
  localparam int COUNT_CENTRE_HELD = 20;
  localparam int COUNT_CENTRE_WAITS = 21;
  localparam int EQ_COUNT_CENTRE_STEPS = 7;
  localparam int EQ_COUNT_STEPS_DROPPED = 8;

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
  centre_shift_t tr_eq_centre;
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
      .tr_eq_centre(tr_eq_centre),
      .tr_ctrl_status(tr_ctrl_status)
  );

  fd_equalizer u_equalizer (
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
    sample_block_t block;
    block_tag_t tag;
    centre_shift_t centre;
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
  longint blocks_sent;
  int samples_out;
  int symbols_out;
  int centroids_out;
  logic signed [7:0] centroid_now;
  real previous_re[2];
  real previous_im[2];
  real jones_theta;

  // Centering steps seen at the timing output, and how they met commits
  int steps_removed;
  int steps_repeated;
  int steps_on_marked;

  // Transmitted symbols by index, bit 0 the sign of re and bit 1 the sign of im
  byte transmitted[2][$];

  // Symbol accounting per equalizer output: correlation with each transmitted polarization at
  // each lag, then the reference lag, polarization and rotation that every later symbol must meet
  bit measure_on;
  bit account_on;
  real match_re[2][2][LAG_RANGE];
  real match_im[2][2][LAG_RANGE];
  int reference_lag[2];
  int reference_pol[2];
  real reference_re[2];
  real reference_im[2];
  bit exchange_pending[$];
  longint symbols_checked;
  longint symbol_errors;
  int output_swapped;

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
          check(tr_eq_centre == expected.centre, $sformatf(
                "centering step of seq %0d: expected %0d, seen %0d, pair bit-exact",
                expected.tag.seq, expected.centre.step, tr_eq_centre.step));
          if (tr_eq_centre.step == -2'sd1) steps_removed++;
          if (tr_eq_centre.step == 2'sd1) steps_repeated++;
          if (tr_eq_centre.step != 2'sd0 && tr_eq_tag.commit) steps_on_marked++;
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
          account(eq_foe_block, eq_foe_tag);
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

  // Equalizer output symbol k of block b is symbol b·LANES + k of the output stream. A row
  // exchange swaps the outputs from its marked block on.
  task automatic account(input symbol_block_t block, input block_tag_t tag);
    if (tag.commit && exchange_pending.size() != 0) begin
      if (exchange_pending.pop_front()) output_swapped ^= 1;
    end
    for (int output_pol = 0; output_pol < 2; output_pol++) begin
      int source;
      source = output_pol ^ output_swapped;
      for (int k = 0; k < LANES; k++) begin
        cplx_t z;
        longint index;
        z = (output_pol == 0) ? block.x[k] : block.y[k];
        index = longint'(symbols_out) * LANES + k;
        if (measure_on) begin
          for (int lag = 0; lag < LAG_RANGE; lag++) begin
            if (index - lag >= 0 && index - lag < transmitted[0].size()) begin
              for (int p = 0; p < 2; p++) begin
                real symbol_re;
                real symbol_im;
                symbol_re = transmitted[p][index-lag][0] ? -1.0 : 1.0;
                symbol_im = transmitted[p][index-lag][1] ? -1.0 : 1.0;
                match_re[source][p][lag] += real'(z.re) * symbol_re + real'(z.im) * symbol_im;
                match_im[source][p][lag] += real'(z.im) * symbol_re - real'(z.re) * symbol_im;
              end
            end
          end
        end
        if (account_on) begin
          longint sent;
          real rotated_re;
          real rotated_im;
          byte symbol;
          sent = index - reference_lag[source];
          rotated_re = real'(z.re) * reference_re[source] + real'(z.im) * reference_im[source];
          rotated_im = real'(z.im) * reference_re[source] - real'(z.re) * reference_im[source];
          symbol = transmitted[reference_pol[source]][sent];
          symbols_checked++;
          if ((rotated_re < 0.0) != symbol[0] || (rotated_im < 0.0) != symbol[1]) begin
            symbol_errors++;
            if (symbol_errors <= 5)
              $display("  symbol error: output %0d lane %0d of seq %0d", output_pol, k, tag.seq);
          end
        end
      end
    end
  endtask

  function automatic void measure_start();
    for (int o = 0; o < 2; o++)
      for (int p = 0; p < 2; p++)
        for (int lag = 0; lag < LAG_RANGE; lag++) begin
          match_re[o][p][lag] = 0.0;
          match_im[o][p][lag] = 0.0;
        end
    measure_on = 1'b1;
  endfunction

  // Best lag and polarization of each output, which must stand out and, with check set, equal
  // the reference found earlier
  function automatic void measure_end(input string name, input bit compare);
    measure_on = 1'b0;
    for (int o = 0; o < 2; o++) begin
      real best;
      real second;
      int best_lag;
      int best_pol;
      best = -1.0;
      second = -1.0;
      best_lag = 0;
      best_pol = 0;
      for (int p = 0; p < 2; p++) begin
        for (int lag = 0; lag < LAG_RANGE; lag++) begin
          real size;
          size = match_re[o][p][lag] ** 2 + match_im[o][p][lag] ** 2;
          if (size > best) begin
            second = best;
            best = size;
            best_lag = lag;
            best_pol = p;
          end else if (size > second) begin
            second = size;
          end
        end
      end
      $display("%s: output %0d carries polarization %0d at a lag of %0d (match ratio %0.1f)", name,
               o, best_pol, best_lag, $sqrt(best / second));
      check($sqrt(best / second) > MATCH_RATIO, $sformatf(
            "%s: output %0d matches one lag (ratio %0.1f)", name, o, $sqrt(best / second)));
      if (compare) begin
        check(best_lag == reference_lag[o] && best_pol == reference_pol[o], $sformatf(
              "%s: output %0d keeps lag %0d and polarization %0d, found %0d and %0d", name, o,
              reference_lag[o], reference_pol[o], best_lag, best_pol));
      end else begin
        reference_lag[o] = best_lag;
        reference_pol[o] = best_pol;
        reference_re[o] = match_re[o][best_pol][best_lag];
        reference_im[o] = match_im[o][best_pol][best_lag];
      end
    end
  endfunction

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
        bit sign_re;
        bit sign_im;
        sign_re = 1'($urandom_range(1));
        sign_im = 1'($urandom_range(1));
        symbol_re[p] = sign_re ? -1.0 : 1.0;
        symbol_im[p] = sign_im ? -1.0 : 1.0;
        transmitted[p].push_back(byte'({sign_im, sign_re}));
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
    fd_dpi_tr_output(samples.block, out_tag, samples.centre);
    samples.tag = block_tag_t'(out_tag[$bits(block_tag_t)-1:0]);
    expected_samples.push_back(samples);
    fd_dpi_eq_block(ctrl_eq_cfg, samples.block, int'(samples.tag), samples.centre, symbols.block,
                    out_tag, centroid);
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
    blocks_sent++;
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
    exchange_pending.push_back(eq_cfg.row_exchange);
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

  // Both rows move by the given number of whole symbols (positive is later): exchange, shift
  // the Y row, exchange back, shift the Y row
  task automatic shift_taps(input tr_cfg_t tr_cfg, input eq_cfg_t eq_cfg, input int symbols);
    eq_cfg.row_exchange = 1'b1;
    commit(tr_cfg, eq_cfg);
    eq_cfg.row_exchange = 1'b0;
    eq_cfg.y_shift = 4'(symbols);
    commit(tr_cfg, eq_cfg);
    eq_cfg.y_shift = '0;
    eq_cfg.row_exchange = 1'b1;
    commit(tr_cfg, eq_cfg);
    eq_cfg.row_exchange = 1'b0;
    eq_cfg.y_shift = 4'(symbols);
    commit(tr_cfg, eq_cfg);
  endtask

  // The taps sit the given number of symbols off centre. Centering on the enabling commit must
  // take exactly that many steps of the sign that brings them back, 512 blocks apart, move the
  // accumulator by one symbol each, centre the taps within CENTRE_BLOCKS and keep every output
  // symbol. A marked block with a command and a freeze change is sent on the block that takes
  // the second step.
  task automatic centre_from(input string name, input tr_cfg_t tr_cfg, input eq_cfg_t eq_cfg,
                             input int symbols);
    int sign;
    int count_same;
    int count_other;
    longint same_before;
    longint other_before;
    int removed_before;
    int repeated_before;
    int marked_before;
    longint blocks_start;
    real start_accumulator;
    real least_accumulator;
    real most_accumulator;
    real moved;
    int start_centroid;
    int worst_centroid;
    int centroid_sum;
    int centroid_count;
    int blocks;
    bit command_sent;
    eq_cfg_t command_cfg;

    sign = symbols > 0 ? -1 : 1;
    count_same = sign < 0 ? COUNT_CENTRE_DOWN : COUNT_CENTRE_UP;
    count_other = sign < 0 ? COUNT_CENTRE_UP : COUNT_CENTRE_DOWN;
    traffic(200);
    drain();
    start_centroid = int'(centroid_now);
    $display("%s: accumulator %0.4f symbol, centroid %0d", name, accumulator_symbols(),
             start_centroid);
    check(symbols * start_centroid > (symbols * symbols * CENTROID_SYMBOL) / 2, $sformatf(
          "%s: the taps start about %0d symbols off centre (centroid %0d)", name, symbols,
          start_centroid));

    // Reference lag of every output before centering
    measure_start();
    traffic(100);
    drain();
    measure_end(name, 1'b0);
    account_on = 1'b1;
    symbols_checked = 0;
    symbol_errors = 0;

    same_before = fd_dpi_tr_count(count_same);
    other_before = fd_dpi_tr_count(count_other);
    removed_before = steps_removed;
    repeated_before = steps_repeated;
    marked_before = steps_on_marked;
    start_accumulator = accumulator_symbols();
    least_accumulator = start_accumulator;
    most_accumulator = start_accumulator;
    tr_cfg.track = 1'b1;
    tr_cfg.centroid_enable = 1'b1;
    commit(tr_cfg, eq_cfg);
    blocks_start = blocks_sent - 41;
    command_sent = 1'b0;
    worst_centroid = 0;
    centroid_sum = 0;
    centroid_count = 0;
    blocks = 40;
    while (blocks < CENTRE_BLOCKS + 300) begin
      if (!command_sent && fd_dpi_tr_count(count_same) - same_before == 1
          && fd_dpi_tr_count(COUNT_MARKER_PENDING) == 0
          && fd_dpi_tr_peek_centre(ctrl_tr_cfg) == sign) begin
        // The step's block and the marked block after it reach the equalizer together
        send_block(1'b0);
        command_cfg = eq_cfg;
        command_cfg.freeze = !eq_cfg.freeze;
        command_cfg.row_exchange = 1'b1;
        ctrl_eq_cfg = command_cfg;
        exchange_pending.push_back(1'b1);
        send_block(1'b1);
        command_sent = 1'b1;
        traffic(60);
        command_cfg.row_exchange = 1'b1;
        command_cfg.freeze = eq_cfg.freeze;
        commit(tr_cfg, command_cfg);
        ctrl_eq_cfg = eq_cfg;
      end else begin
        if ($urandom_range(49) == 0) idle_cycle();
        send_block(1'b0);
      end
      blocks = int'(blocks_sent - blocks_start);
      if (accumulator_symbols() < least_accumulator) least_accumulator = accumulator_symbols();
      if (accumulator_symbols() > most_accumulator) most_accumulator = accumulator_symbols();
      if (blocks >= CENTRE_BLOCKS) begin
        if (centroid_now > worst_centroid || -centroid_now > worst_centroid)
          worst_centroid = centroid_now < 0 ? -centroid_now : centroid_now;
        centroid_sum += int'(centroid_now);
        centroid_count++;
      end
      if (blocks % 200 == 0 && blocks_sent != blocks_start)
        $display("%s: block %0d, accumulator %0.4f symbol, centroid %0d", name, blocks,
                 accumulator_symbols(), centroid_now);
    end
    drain();
    moved = accumulator_symbols() - start_accumulator;
    $display("%s: %0d steps, accumulator moved %0.4f symbol (range %0.4f to %0.4f)", name,
             fd_dpi_tr_count(count_same) - same_before, moved,
             least_accumulator - start_accumulator, most_accumulator - start_accumulator);
    $display("%s: centroid %0d at the start, %0.2f on average and %0d at worst from block %0d",
             name, start_centroid, real'(centroid_sum) / real'(centroid_count), worst_centroid,
             CENTRE_BLOCKS);

    check(fd_dpi_tr_count(count_same) - same_before == longint'(symbols * -sign)
          && fd_dpi_tr_count(count_other) == other_before, $sformatf(
          "%s: %0d centering steps of %0d, model took %0d and %0d of the other sign", name,
          symbols * -sign, sign, fd_dpi_tr_count(count_same) - same_before,
          fd_dpi_tr_count(count_other) - other_before));
    check((sign < 0 ? steps_removed - removed_before : steps_repeated - repeated_before)
          == symbols * -sign && (sign < 0 ? steps_repeated - repeated_before
          : steps_removed - removed_before) == 0, $sformatf(
          "%s: %0d timing output blocks carry a step of %0d", name, symbols * -sign, sign));
    check(moved > real'(-symbols) - 0.02 && moved < real'(-symbols) + 0.02,
          $sformatf("%s: the accumulator moves by %0d symbols (moved %0.4f)", name, -symbols,
                    moved));
    check(worst_centroid < CENTRE_THRESHOLD, $sformatf(
          "%s: the centroid stays within %0d of the centre from block %0d (worst %0d)", name,
          CENTRE_THRESHOLD - 1, CENTRE_BLOCKS, worst_centroid));
    // Whole-symbol steps bring the main lobe back within half a symbol of the
    // centre, and CMA chooses where inside that it settles
    check(centroid_sum <= 16 * centroid_count && centroid_sum >= -16 * centroid_count, $sformatf(
          "%s: the centroid returns within half a symbol of the centre (mean %0.2f)", name,
          real'(centroid_sum) / real'(centroid_count)));
    check(command_sent && steps_on_marked > marked_before, $sformatf(
          "%s: a row exchange and a freeze change land on the block of a step", name));

    // Every symbol kept, and the lags unchanged
    account_on = 1'b0;
    $display("%s: %0d output symbols checked, %0d differ from the transmitted ones", name,
             symbols_checked, symbol_errors);
    check(symbols_checked > longint'(CENTRE_BLOCKS) * LANES, $sformatf(
          "%s: %0d output symbols checked", name, symbols_checked));
    check(symbol_errors == 0, $sformatf(
          "%s: no output symbol lost or repeated (%0d differ)", name, symbol_errors));
    measure_start();
    traffic(100);
    drain();
    measure_end(name, 1'b1);
  endtask

  initial begin
    tr_cfg_t tr_cfg;
    eq_cfg_t eq_cfg;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    seq_in = 0;
    blocks_sent = 0;
    samples_out = 0;
    symbols_out = 0;
    centroids_out = 0;
    steps_removed = 0;
    steps_repeated = 0;
    steps_on_marked = 0;
    centroid_now = '0;
    measure_on = 1'b0;
    account_on = 1'b0;
    output_swapped = 0;
    jones_theta = PI / 7.0 + PI / 40.0 * real'(seed % 5);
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

    // Reset gains and step sizes, loop on, centering off, guard off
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
    traffic(SETTLE_BLOCKS);
    drain();
    $display("converged: accumulator %0.4f symbol, centroid %0d", accumulator_symbols(),
             centroid_now);
    check(centroid_now >= -16 && centroid_now <= 16, $sformatf(
          "taps converge within half a symbol of the centre (%0d)", centroid_now));

    // Three symbols late, adapting
    shift_taps(tr_cfg, eq_cfg, SHIFT_SYMBOLS);
    centre_from("late taps", tr_cfg, eq_cfg, SHIFT_SYMBOLS);

    // Three symbols early with the equalizer frozen, so only the steps move the taps
    tr_cfg.track = 1'b1;
    tr_cfg.centroid_enable = 1'b0;
    eq_cfg.freeze = 1'b1;
    commit(tr_cfg, eq_cfg);
    shift_taps(tr_cfg, eq_cfg, -SHIFT_SYMBOLS);
    centre_from("early taps, frozen", tr_cfg, eq_cfg, -SHIFT_SYMBOLS);

    check(fd_dpi_tr_count(COUNT_DROPS) == 0, "no repacker drop");
    $display("%0d timing blocks, %0d equalizer blocks and %0d centroids compared", samples_out,
             symbols_out, centroids_out);
    $display("%0d steps removed a symbol and %0d repeated one, %0d met a marked block",
             steps_removed, steps_repeated, steps_on_marked);
    $display("%0d emits held back, %0d repeats waited, %0d gradient steps dropped across a step",
             fd_dpi_tr_count(COUNT_CENTRE_HELD), fd_dpi_tr_count(COUNT_CENTRE_WAITS),
             fd_dpi_eq_count(EQ_COUNT_STEPS_DROPPED));
    check(fd_dpi_eq_count(EQ_COUNT_CENTRE_STEPS) == steps_removed + steps_repeated, $sformatf(
          "the equalizer model moved its taps on %0d blocks", fd_dpi_eq_count(
          EQ_COUNT_CENTRE_STEPS)));
    finish_report();
  end
endmodule
