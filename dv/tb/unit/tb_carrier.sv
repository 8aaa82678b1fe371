// Unit testbench of carrier recovery
module tb_carrier;
  import fd_pkg::*;

  localparam int BLOCK_W = $bits(symbol_block_t);
  localparam int FORMAT_QPSK = int'(FMT_QPSK);
  localparam int FORMAT_16QAM = int'(FMT_16QAM);
  localparam int FORMAT_64QAM = int'(FMT_64QAM);
  localparam int FRAME_CFG_W = $bits(frame_cfg_t);
  localparam int NCO_TAG_W = $bits(nco_tag_t);
  localparam int FRAME_TAG_W = $bits(frame_tag_t);
  localparam int ERROR_W = $bits(error_fb_t);
  localparam int FREQ_W = $bits(freq_fb_t);
  // Latencies of the unit section, plusargs override them only to study a failure
  int latency_block = 35;
  int latency_freq = 30;
  int latency_error = 38;
  localparam int BLOCKS_PER_FRAME = FRAME_LEN / LANES;
  localparam longint WATCHDOG_CYCLES = 64'd12 * BLOCKS_PER_FRAME + 64'd80000;
  localparam real TWO_PI = 6.283185307179586;

  // Model and stimulus
  import "DPI-C" function int fdb_init(input int lanes);
  import "DPI-C" function int fdb_model_errors();
  import "DPI-C" function void fdb_gen_init(
    input int lanes,
    input int seed
  );
  import "DPI-C" function void fdb_gen_seeds(
    input int seed_x,
    input int seed_y
  );
  import "DPI-C" function void fdb_gen_frame(
    input int format,
    input int spacing
  );
  import "DPI-C" function void fdb_gen_index(input int index);
  import "DPI-C" function void fdb_gen_channel(
    input int  noise_only,
    input real noise_rms,
    input real amplitude,
    input int  swap,
    input int  quad_x,
    input int  quad_y
  );
  import "DPI-C" function void fdb_gen_phase(
    input real phase,
    input real freq,
    input real linewidth
  );
  import "DPI-C" function int fdb_gen_block(
    output bit [BLOCK_W-1:0] block,
    input int slot
  );
  import "DPI-C" function void fdb_gen_skip();
  import "DPI-C" function int fdb_gen_tx(
    input int slot,
    input int pol,
    input int lane,
    input int imag
  );
  import "DPI-C" function int fdb_gen_current_index();
  import "DPI-C" function void fdb_cpr_reset(input bit [FRAME_CFG_W-1:0] cfg);
  import "DPI-C" function int fdb_cpr_block(
    input bit [BLOCK_W-1:0] block,
    input int tag,
    input bit [NCO_TAG_W-1:0] nco,
    input bit [FRAME_TAG_W-1:0] frame,
    input bit [FRAME_CFG_W-1:0] cfg,
    output bit [BLOCK_W-1:0] out_block,
    output int out_tag,
    output bit [FRAME_TAG_W-1:0] out_frame,
    output bit [ERROR_W-1:0] out_error,
    output bit [FREQ_W-1:0] out_freq
  );

  typedef struct {
    bit [BLOCK_W-1:0] block;
    block_tag_t tag;
    bit [FRAME_TAG_W-1:0] frame;
    longint due;
  } expected_block_t;

  typedef struct {
    error_fb_t error;
    longint due;
  } expected_error_t;

  typedef struct {
    freq_fb_t freq;
    longint   due;
  } expected_freq_t;

  // Clock, reset and the unit
  logic clk = 1'b0;
  logic rst_n;
  logic fs_cpr_valid;
  symbol_block_t fs_cpr_block;
  block_tag_t fs_cpr_tag;
  nco_tag_t fs_cpr_nco;
  frame_tag_t fs_cpr_frame;
  frame_cfg_t ctrl_cpr_frame_cfg;
  logic cpr_dm_valid;
  symbol_block_t cpr_dm_block;
  block_tag_t cpr_dm_tag;
  frame_tag_t cpr_dm_frame;
  error_fb_t cpr_eq_error;
  freq_fb_t cpr_foe_freq;
  cpr_status_t cpr_ctrl_status;

  always #1 clk = ~clk;

  fd_carrier dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .fs_cpr_valid      (fs_cpr_valid),
      .fs_cpr_block      (fs_cpr_block),
      .fs_cpr_tag        (fs_cpr_tag),
      .fs_cpr_nco        (fs_cpr_nco),
      .fs_cpr_frame      (fs_cpr_frame),
      .ctrl_cpr_frame_cfg(ctrl_cpr_frame_cfg),
      .cpr_dm_valid      (cpr_dm_valid),
      .cpr_dm_block      (cpr_dm_block),
      .cpr_dm_tag        (cpr_dm_tag),
      .cpr_dm_frame      (cpr_dm_frame),
      .cpr_eq_error      (cpr_eq_error),
      .cpr_foe_freq      (cpr_foe_freq),
      .cpr_ctrl_status   (cpr_ctrl_status)
  );

  // Test state
  int passed;
  int failed;
  int reported;
  int report_limit;
  longint cycle;
  int seed;
  int idle_percent;
  bit lock_now;
  bit drop_next;
  bit epoch_state;
  bit newest_state;
  logic [SEQ_W-1:0] next_seq;
  logic [INDEX_W-1:0] unlocked_index;
  expected_block_t block_queue[$];
  expected_error_t error_queue[$];
  expected_freq_t freq_queue[$];
  // lock history by seq slot, for the phase check
  bit locked_at[1024];
  int run_at[1024];
  int locked_run;
  int steady_needed;
  int phase_checks;
  int phase_outliers;
  real phase_bound;
  real worst_residual;
  real freq_sum;
  int freq_count;
  real injected_freq;
  int blocks_checked;
  int errors_checked;
  int freqs_checked;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reported < report_limit) begin
        reported++;
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  function automatic frame_cfg_t make_cfg(input int format, input int spacing, input int avg_m);
    frame_cfg_t cfg;
    // fields of later releases take random values to show they are ignored
    cfg = frame_cfg_t'({($bits(frame_cfg_t) / 32 + 1) {$urandom}});
    cfg.format = format_e'(format);
    cfg.spacing = SPACING_W'(spacing);
    cfg.seed_x = SEED_X_DEFAULT;
    cfg.seed_y = SEED_Y_DEFAULT;
    cfg.avg_m = 2'(avg_m);
    return cfg;
  endfunction

  // Frame sideband as the frame synchronizer builds it
  function automatic frame_tag_t make_frame(input bit lock, input int index, input bit commit);
    frame_tag_t frame;
    int start;
    frame.lock = lock;
    frame.index = INDEX_W'(index);
    frame.cfg_epoch = !newest_state;
    if (commit) newest_state = !newest_state;
    start = (FRAME_LEN - index) % FRAME_LEN;
    if (epoch_state == newest_state) begin
      frame.epoch = {LANES{epoch_state}};
    end else if (!lock) begin
      frame.epoch = {LANES{newest_state}};
      epoch_state = newest_state;
    end else if (start < LANES) begin
      for (int l = 0; l < LANES; l++) frame.epoch[l] = l < start ? epoch_state : newest_state;
      epoch_state = newest_state;
    end else begin
      frame.epoch = {LANES{epoch_state}};
    end
    return frame;
  endfunction

  task automatic drive_cycle(input bit send_block, input bit commit, input frame_cfg_t next_cfg);
    bit [BLOCK_W-1:0] block_bits;
    bit [BLOCK_W-1:0] out_bits;
    bit [NCO_TAG_W-1:0] nco_bits;
    bit [FRAME_TAG_W-1:0] out_frame;
    bit [ERROR_W-1:0] out_error;
    bit [FREQ_W-1:0] out_freq;
    frame_tag_t frame;
    block_tag_t tag;
    int index0;
    int out_tag;
    if (send_block) begin
      if (commit) begin
        ctrl_cpr_frame_cfg = next_cfg;
        fdb_gen_frame(int'(next_cfg.format), int'(next_cfg.spacing));
      end
      index0 = fdb_gen_block(block_bits, int'(next_seq));
      nco_bits = NCO_TAG_W'({$urandom, $urandom});
      tag.seq = next_seq;
      tag.commit = commit;
      tag.drop = drop_next;
      drop_next = 1'b0;
      frame = make_frame(lock_now, lock_now ? index0 : int'(unlocked_index), commit);
      unlocked_index = unlocked_index + INDEX_W'(LANES);
      locked_run = lock_now ? locked_run + 1 : 0;
      locked_at[next_seq] = lock_now;
      run_at[next_seq] = locked_run;
      if (fdb_cpr_block(
              block_bits,
              int'(tag),
              nco_bits,
              frame,
              ctrl_cpr_frame_cfg,
              out_bits,
              out_tag,
              out_frame,
              out_error,
              out_freq
          ) != 0) begin
        expected_block_t item;
        error_fb_t error;
        freq_fb_t freq;
        item.block = out_bits;
        item.tag   = block_tag_t'(out_tag);
        item.frame = out_frame;
        item.due   = cycle + longint'(latency_block);
        block_queue.push_back(item);
        error = error_fb_t'(out_error);
        freq  = freq_fb_t'(out_freq);
        if (error.valid) error_queue.push_back('{error, cycle + longint'(latency_error)});
        if (freq.valid) freq_queue.push_back('{freq, cycle + longint'(latency_freq)});
        // a block is steady when it and the look-ahead after it stayed locked
        if (locked_at[item.tag.seq] && run_at[item.tag.seq] > steady_needed &&
            locked_run == run_at[item.tag.seq] + CPR_LOOKAHEAD_BLOCKS) begin
          phase_check(item.tag.seq, symbol_block_t'(out_bits));
          if (freq.valid) begin
            freq_sum += real'(freq.error);
            freq_count++;
          end
        end
      end
      fs_cpr_valid <= 1'b1;
      fs_cpr_block <= symbol_block_t'(block_bits);
      fs_cpr_tag <= tag;
      fs_cpr_nco <= nco_tag_t'(nco_bits);
      fs_cpr_frame <= frame;
      next_seq <= next_seq + 1'b1;
    end else begin
      fs_cpr_valid <= 1'b0;
      fs_cpr_block <= symbol_block_t'(BLOCK_W'({(BLOCK_W / 32 + 1) {$urandom}}));
      fs_cpr_tag   <= block_tag_t'($urandom);
      fs_cpr_frame <= frame_tag_t'(FRAME_TAG_W'({(FRAME_TAG_W / 32 + 1) {$urandom}}));
    end
  endtask

  // Residual phase of a corrected block against the transmitted symbols
  function automatic void phase_check(input logic [SEQ_W-1:0] seq, input symbol_block_t block);
    real sum_re;
    real sum_im;
    real residual;
    sum_re = 0.0;
    sum_im = 0.0;
    for (int l = 0; l < LANES; l++) begin
      for (int p = 0; p < 2; p++) begin
        real z_re;
        real z_im;
        real t_re;
        real t_im;
        if (p == 0) begin
          z_re = real'(block.x[l].re);
          z_im = real'(block.x[l].im);
        end else begin
          z_re = real'(block.y[l].re);
          z_im = real'(block.y[l].im);
        end
        t_re = real'(fdb_gen_tx(int'(seq), p, l, 0));
        t_im = real'(fdb_gen_tx(int'(seq), p, l, 1));
        sum_re += z_re * t_re + z_im * t_im;
        sum_im += z_im * t_re - z_re * t_im;
      end
    end
    residual = $atan2(sum_im, sum_re) / TWO_PI;
    if (residual < 0) residual = -residual;
    if (residual > worst_residual) worst_residual = residual;
    phase_checks++;
    if (residual > phase_bound) begin
      phase_outliers++;
      check(0, $sformatf("seq %0d residual phase %f turns above %f", seq, residual, phase_bound));
    end
  endfunction

  task automatic check_outputs();
    if (cpr_dm_valid) begin
      if (block_queue.size() == 0) begin
        check(0, "output block with none expected");
      end else begin
        expected_block_t item;
        item = block_queue.pop_front();
        check(cpr_dm_block == symbol_block_t'(item.block), $sformatf(
              "block seq %0d differs", item.tag.seq));
        check(cpr_dm_tag == item.tag, $sformatf("tag %h expected %h", cpr_dm_tag, item.tag));
        check(cpr_dm_frame == frame_tag_t'(item.frame), $sformatf(
              "frame tag seq %0d differs", item.tag.seq));
        check(cycle == item.due, $sformatf(
              "seq %0d left at cycle %0d, expected %0d", item.tag.seq, cycle, item.due));
        blocks_checked++;
      end
    end
    if (cpr_eq_error.valid) begin
      if (error_queue.size() == 0) begin
        check(0, $sformatf("decision error seq %0d with none expected", cpr_eq_error.seq));
      end else begin
        expected_error_t item;
        item = error_queue.pop_front();
        check(cpr_eq_error == item.error, $sformatf(
              "decision error seq %0d differs (expected seq %0d)", cpr_eq_error.seq, item.error.seq
              ));
        check(cycle == item.due, $sformatf(
              "decision error seq %0d at cycle %0d, expected %0d", cpr_eq_error.seq, cycle, item.due
              ));
        errors_checked++;
      end
    end
    if (cpr_foe_freq.valid) begin
      if (freq_queue.size() == 0) begin
        check(0, $sformatf("frequency error seq %0d with none expected", cpr_foe_freq.seq));
      end else begin
        expected_freq_t item;
        item = freq_queue.pop_front();
        check(cpr_foe_freq == item.freq, $sformatf(
              "frequency error seq %0d value %0d, expected seq %0d value %0d",
              cpr_foe_freq.seq,
              cpr_foe_freq.error,
              item.freq.seq,
              item.freq.error
              ));
        check(
            cycle == item.due, $sformatf(
            "frequency error seq %0d at cycle %0d, expected %0d", cpr_foe_freq.seq, cycle, item.due
            ));
        freqs_checked++;
      end
    end
    if (cpr_ctrl_status != '0) check(0, "slip status set");
    if (block_queue.size() > 0 && cycle > block_queue[0].due) begin
      check(0, $sformatf("seq %0d never left", block_queue[0].tag.seq));
      void'(block_queue.pop_front());
    end
    if (error_queue.size() > 0 && cycle > error_queue[0].due) begin
      check(0, "a decision error never came");
      void'(error_queue.pop_front());
    end
    if (freq_queue.size() > 0 && cycle > freq_queue[0].due) begin
      check(0, "a frequency error never came");
      void'(freq_queue.pop_front());
    end
  endtask

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    fs_cpr_valid <= 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      check(!cpr_dm_valid && !cpr_eq_error.valid && !cpr_foe_freq.valid,
            "output valid during reset");
    end
    block_queue.delete();
    error_queue.delete();
    freq_queue.delete();
    next_seq <= '0;
    drop_next = 1'b0;
    epoch_state = 1'b0;
    newest_state = 1'b0;
    locked_run = 0;
    fdb_cpr_reset(ctrl_cpr_frame_cfg);
    rst_n <= 1'b1;
  endtask

  task automatic run_blocks(input int count);
    int sent;
    sent = 0;
    while (sent < count) begin
      @(negedge clk);
      check_outputs();
      if ($urandom_range(0, 99) >= idle_percent) begin
        drive_cycle(1'b1, 1'b0, ctrl_cpr_frame_cfg);
        sent++;
      end else begin
        drive_cycle(1'b0, 1'b0, ctrl_cpr_frame_cfg);
      end
    end
  endtask

  // The marked block loads next_cfg, the stream follows from the next frame start
  task automatic commit_block(input frame_cfg_t next_cfg);
    @(negedge clk);
    check_outputs();
    drive_cycle(1'b1, 1'b1, next_cfg);
  endtask

  task automatic drain();
    repeat (latency_error + 4) begin
      @(negedge clk);
      check_outputs();
      drive_cycle(1'b0, 1'b0, ctrl_cpr_frame_cfg);
    end
  endtask

  // Lock drops for a few blocks while the stream jumps to a new start index
  task automatic relock_at(input int index, input frame_cfg_t cfg);
    lock_now = 1'b0;
    run_blocks(2);
    commit_block(cfg);
    fdb_gen_frame(int'(cfg.format), int'(cfg.spacing));
    fdb_gen_index(index);
    lock_now = 1'b1;
  endtask

  function automatic void set_ramp(input real freq, input int crossing_block, input real linewidth);
    // the phase crosses one half turn between lane LANES-1 of one block and lane 0 of the next
    real start;
    start = 0.5 - freq * (real'(crossing_block * LANES) - 0.5);
    start = start - $floor(start);
    injected_freq = freq;
    fdb_gen_phase(start, freq, linewidth);
    // the phase jumps here, so no block whose references straddle it is checked
    locked_run = 0;
  endfunction

  // Allowed residual for a configuration, the drift over the averaging window plus noise
  function automatic void set_bound(input frame_cfg_t cfg);
    real spacing;
    real span;
    spacing = real'(int'(cfg.spacing) < SPACING_MIN ? SPACING_MIN : int'(cfg.spacing));
    span = real'(int'(cfg.avg_m) > AVG_M_MAX ? AVG_M_MAX : int'(cfg.avg_m)) * spacing + 16.0;
    phase_bound = 0.015 + (injected_freq < 0 ? -injected_freq : injected_freq) * span;
    steady_needed = int'((real'(AVG_M_MAX) + 2.0) * spacing) / LANES + 2;
  endfunction

  // The mean frequency error must match the injected ramp in frequency word units
  function automatic void freq_report(input string where);
    real expected;
    real mean;
    expected = injected_freq * 4294967296.0;
    mean = freq_count > 0 ? freq_sum / real'(freq_count) : 0.0;
    check(freq_count > 50 && mean > 0.9 * expected - 2000.0 && mean < 1.1 * expected + 2000.0,
          $sformatf(
          "%s: mean frequency error %f over %0d blocks, injected %f",
          where,
          mean,
          freq_count,
          expected
          ));
    $display("tb_carrier: %s mean frequency error %f, injected %f", where, mean, expected);
    freq_sum   = 0.0;
    freq_count = 0;
  endfunction

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    frame_cfg_t cfg;
    int frame_starts;
    passed = 0;
    failed = 0;
    reported = 0;
    cycle = 0;
    seed = 1;
    idle_percent = 20;
    lock_now = 1'b0;
    drop_next = 1'b0;
    epoch_state = 1'b0;
    newest_state = 1'b0;
    unlocked_index = '0;
    locked_run = 0;
    phase_checks = 0;
    phase_outliers = 0;
    worst_residual = 0.0;
    freq_sum = 0.0;
    freq_count = 0;
    blocks_checked = 0;
    errors_checked = 0;
    freqs_checked = 0;
    frame_starts = LANES;
    report_limit = 10;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("report=%d", report_limit));
    void'($value$plusargs("latency_block=%d", latency_block));
    void'($value$plusargs("latency_freq=%d", latency_freq));
    void'($value$plusargs("latency_error=%d", latency_error));
    void'($value$plusargs("frame_starts=%d", frame_starts));
    process::self().srandom(seed);
    if (fdb_init(LANES) != 0) $fatal(1, "model does not take LANES = %0d", LANES);
    fdb_gen_init(LANES, seed);
    fdb_gen_channel(0, 25.0, 1.0, 0, 0, 0);

    // S = 16, M = 0, QPSK, pilots on lane 0, phase crossing a half turn at block edges
    cfg = make_cfg(FORMAT_QPSK, 16, 0);
    ctrl_cpr_frame_cfg = cfg;
    fdb_gen_frame(FORMAT_QPSK, 16);
    fdb_gen_index(FRAME_LEN - 8 * LANES);
    set_ramp(1.0 / 4096.0, 40, 0.0);
    set_bound(cfg);
    rst_n = 1'b0;
    fs_cpr_valid = 1'b0;
    next_seq = '0;
    repeat (3) @(negedge clk);
    apply_reset(2);
    lock_now = 1'b1;
    run_blocks(BLOCKS_PER_FRAME + 200);
    freq_report("S = 16, M = 0");

    // S = 128, M = 2, 16QAM by a commit while locked, then pilots on lane LANES-1
    cfg = make_cfg(FORMAT_16QAM, 128, 2);
    set_bound(cfg);
    commit_block(cfg);
    run_blocks(BLOCKS_PER_FRAME / 2);
    relock_at(FRAME_LEN - 20 * LANES + 1, cfg);
    // a slower ramp, so that one pair of pilots 128 symbols apart stays inside 24 bits at LANES = 8
    set_ramp(1.0 / 16384.0, 40, 0.00002);
    freq_sum   = 0.0;
    freq_count = 0;
    run_blocks(BLOCKS_PER_FRAME + 100);
    freq_report("S = 128, M = 2");

    // S = 32, M = 1, 64QAM with heavy idles, a drop and a reset in mid-traffic
    idle_percent = 60;
    cfg = make_cfg(FORMAT_64QAM, 32, 1);
    set_bound(cfg);
    relock_at($urandom_range(0, FRAME_LEN - 1), cfg);
    run_blocks(300);
    fdb_gen_skip();
    drop_next = 1'b1;
    run_blocks(200);
    apply_reset($urandom_range(1, 6));
    idle_percent = 10;
    run_blocks(BLOCKS_PER_FRAME / 2);

    // The frame start on every lane with S = 16, each from a new lock interval
    set_ramp(-1.0 / 8192.0, 7, 0.0001);
    for (int lane = 0; lane < frame_starts; lane++) begin
      cfg = make_cfg($urandom_range(0, 1), 16, $urandom_range(0, 2));
      set_bound(cfg);
      relock_at((FRAME_LEN - lane - 6 * LANES) % FRAME_LEN, cfg);
      run_blocks(CPR_LOOKAHEAD_BLOCKS + 20);
    end

    // Pilot spacings with no lane pattern, format code 3 and random M
    for (int round = 0; round < 12; round++) begin
      idle_percent = $urandom_range(0, 70);
      cfg = make_cfg($urandom_range(0, 3), $urandom_range(16, 128), $urandom_range(0, 3));
      if (round == 2) cfg.spacing = 8'($urandom_range(0, 15));
      set_bound(cfg);
      relock_at($urandom_range(0, FRAME_LEN - 1), cfg);
      run_blocks(2 * CPR_LOOKAHEAD_BLOCKS + 100);
    end
    lock_now = 1'b0;
    run_blocks(CPR_LOOKAHEAD_BLOCKS + 2);
    drain();

    check(phase_checks > 100, $sformatf("only %0d blocks had their phase checked", phase_checks));
    check(fdb_model_errors() == 0, $sformatf("model reported %0d errors", fdb_model_errors()));
    $display(
        "tb_carrier: LANES %0d seed %0d, %0d blocks, %0d decision errors, %0d frequency errors",
        LANES, seed, blocks_checked, errors_checked, freqs_checked);
    $display("tb_carrier: %0d phase checks, worst residual %f turns, bound %f", phase_checks,
             worst_residual, phase_bound);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_carrier failed");
    $finish;
  end

endmodule
