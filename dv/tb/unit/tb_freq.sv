// Unit testbench of the frequency offset estimator
module tb_freq;
  import fd_pkg::*;

  localparam int BLOCK_W = $bits(symbol_block_t);
  localparam int CFG_W = $bits(foe_cfg_t);
  localparam int NCO_TAG_W = $bits(nco_tag_t);
  localparam int STATUS_W = $bits(foe_status_t);
  localparam int FB_W = $bits(freq_fb_t);
  localparam int LATENCY = 9;
  localparam int WATCHDOG_CYCLES = 400000;

  // Frequency words for ±4 GHz at 42.67 GBd, 4e9 / 42.67e9 · 2^32
  localparam logic signed [NCO_W-1:0] WORD_PLUS_4GHZ = 32'sd402622394;
  localparam logic signed [NCO_W-1:0] WORD_MINUS_4GHZ = -32'sd402622394;

  // Model and stimulus
  import "DPI-C" function int fdb_init(input int lanes);
  import "DPI-C" function int fdb_model_errors();
  import "DPI-C" function void fdb_gen_init(
    input int lanes,
    input int seed
  );
  import "DPI-C" function int fdb_gen_random(input int range);
  import "DPI-C" function void fdb_gen_frame(
    input int format,
    input int spacing
  );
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
  import "DPI-C" function void fdb_freq_reset(input bit [CFG_W-1:0] cfg);
  import "DPI-C" function void fdb_freq_feedback(input bit [FB_W-1:0] feedback);
  import "DPI-C" function void fdb_freq_block(
    input bit [BLOCK_W-1:0] block,
    input int tag,
    input bit [CFG_W-1:0] cfg,
    output bit [BLOCK_W-1:0] out_block,
    output bit [NCO_TAG_W-1:0] out_nco,
    output bit [STATUS_W-1:0] out_status
  );

  typedef struct {
    bit [BLOCK_W-1:0] block;
    block_tag_t tag;
    bit [NCO_TAG_W-1:0] nco;
    bit [STATUS_W-1:0] status;
    longint due;
    bit step_known;
    longint step;
  } expected_t;

  typedef struct {
    logic [SEQ_W-1:0]   seq;
    logic signed [23:0] error;
  } pending_t;

  // Clock, reset and the unit
  logic clk = 1'b0;
  logic rst_n;
  logic eq_foe_valid;
  symbol_block_t eq_foe_block;
  block_tag_t eq_foe_tag;
  freq_fb_t cpr_foe_freq;
  foe_cfg_t ctrl_foe_cfg;
  logic foe_fs_valid;
  symbol_block_t foe_fs_block;
  block_tag_t foe_fs_tag;
  nco_tag_t foe_fs_nco;
  foe_status_t foe_ctrl_status;

  always #1 clk = ~clk;

  fd_freq dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .eq_foe_valid   (eq_foe_valid),
      .eq_foe_block   (eq_foe_block),
      .eq_foe_tag     (eq_foe_tag),
      .cpr_foe_freq   (cpr_foe_freq),
      .ctrl_foe_cfg   (ctrl_foe_cfg),
      .foe_fs_valid   (foe_fs_valid),
      .foe_fs_block   (foe_fs_block),
      .foe_fs_tag     (foe_fs_tag),
      .foe_fs_nco     (foe_fs_nco),
      .foe_ctrl_status(foe_ctrl_status)
  );

  // Test state
  int passed;
  int failed;
  int reported;
  int report_limit;
  longint cycle;
  int seed;
  int blocks_sent;
  int blocks_checked;
  int feedback_sent;
  int feedback_nonzero;
  int wraps_seen;
  logic [SEQ_W-1:0] next_seq;
  int idle_percent;
  int drop_feedback_percent;
  expected_t expected_queue[$];
  pending_t pending_queue[$];
  bit [STATUS_W-1:0] status_expected;
  bit [NCO_W-1:0] last_phase;
  // results by target seq, for the integrator check that does not use the model
  bit result_valid[1024];
  longint result_error[1024];
  bit previous_known;
  logic [NCO_W-1:0] previous_freq;
  logic [SEQ_W-1:0] previous_seq;
  int step_checks;
  foe_cfg_t loaded_cfg;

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

  function automatic foe_cfg_t make_cfg(input logic signed [NCO_W-1:0] base, input bit track,
                                        input int ki_shift);
    foe_cfg_t cfg;
    cfg = '0;
    cfg.freq_base = base;
    cfg.track_enable = track;
    cfg.ki_shift = 5'(ki_shift);
    // The search fields must be ignored by this release
    cfg.search_start = 1'($urandom_range(0, 1));
    cfg.search_coarse = 24'($urandom);
    cfg.search_fine = 24'($urandom);
    return cfg;
  endfunction

  // Results for blocks that entered, in block order, some never sent
  function automatic void queue_feedback(input logic [SEQ_W-1:0] seq);
    pending_t item;
    int kind;
    if ($urandom_range(0, 99) < drop_feedback_percent) return;
    item.seq = seq;
    kind = $urandom_range(0, 9);
    if (kind == 0) item.error = 24'sh7FFFFF;
    else if (kind == 1) item.error = -24'sh800000;
    else if (kind < 5) item.error = 24'($urandom);
    else item.error = 24'($signed($urandom_range(0, 4000)) - 2000);
    pending_queue.push_back(item);
  endfunction

  // One cycle of stimulus, driven between clock edges
  task automatic drive_cycle(input bit send_block, input bit commit);
    bit [BLOCK_W-1:0] block_bits;
    bit [BLOCK_W-1:0] out_bits;
    bit [NCO_TAG_W-1:0] nco_bits;
    bit [STATUS_W-1:0] status_bits;
    block_tag_t tag;
    expected_t item;
    freq_fb_t feedback;
    bit send_feedback;

    // Feedback, forced when its target block is about to enter
    feedback = '0;
    send_feedback = 0;
    if (pending_queue.size() > 0) begin
      logic [SEQ_W-1:0] target;
      target = pending_queue[0].seq + SEQ_W'(fd_pkg::DELAY_FREQ);
      if ((send_block && next_seq == target) || $urandom_range(0, 99) < 30) send_feedback = 1;
    end
    if (send_feedback) begin
      feedback.valid = 1'b1;
      feedback.seq   = pending_queue[0].seq;
      feedback.error = pending_queue[0].error;
      void'(pending_queue.pop_front());
      fdb_freq_feedback(feedback);
      result_valid[feedback.seq+SEQ_W'(fd_pkg::DELAY_FREQ)] = 1'b1;
      result_error[feedback.seq+SEQ_W'(fd_pkg::DELAY_FREQ)] = longint'(feedback.error);
      feedback_sent++;
      if (feedback.error != 0) feedback_nonzero++;
    end else begin
      feedback.seq   = SEQ_W'($urandom);
      feedback.error = 24'($urandom);
    end
    cpr_foe_freq <= feedback;

    if (send_block) begin
      void'(fdb_gen_block(block_bits, int'(next_seq)));
      tag.seq = next_seq;
      tag.commit = commit;
      tag.drop = 1'b0;
      fdb_freq_block(block_bits, int'(tag), ctrl_foe_cfg, out_bits, nco_bits, status_bits);
      item.block = out_bits;
      item.tag = tag;
      item.nco = nco_bits;
      item.status = status_bits;
      item.due = cycle + longint'(LATENCY);
      // with tracking on and no marker the word moves by exactly round(e, ki_shift)
      if (commit) loaded_cfg = ctrl_foe_cfg;
      item.step_known = loaded_cfg.track_enable && !commit;
      item.step = 0;
      if (result_valid[next_seq]) begin
        longint error;
        int shift;
        error = result_error[next_seq];
        shift = int'(loaded_cfg.ki_shift);
        item.step = shift == 0 ? error : (error + (longint'(1) <<< (shift - 1))) >>> shift;
      end
      result_valid[next_seq] = 1'b0;
      expected_queue.push_back(item);
      eq_foe_valid <= 1'b1;
      eq_foe_block <= symbol_block_t'(block_bits);
      eq_foe_tag   <= tag;
      queue_feedback(next_seq);
      next_seq <= next_seq + 1'b1;
      blocks_sent++;
    end else begin
      eq_foe_valid <= 1'b0;
      eq_foe_block <= symbol_block_t'(BLOCK_W'({(BLOCK_W / 32 + 1) {$urandom}}));
      eq_foe_tag   <= block_tag_t'($urandom);
    end
  endtask

  // Output side, sampled between clock edges
  task automatic check_outputs();
    if (foe_fs_valid) begin
      if (expected_queue.size() == 0) begin
        check(0, "output block with none expected");
      end else begin
        expected_t item;
        item = expected_queue.pop_front();
        check(foe_fs_block == symbol_block_t'(item.block), $sformatf(
              "block seq %0d differs", item.tag.seq));
        check(foe_fs_tag == item.tag, $sformatf("tag %h expected %h", foe_fs_tag, item.tag));
        check(foe_fs_nco == nco_tag_t'(item.nco), $sformatf(
              "nco seq %0d: %h expected %h", item.tag.seq, foe_fs_nco, item.nco));
        check(cycle == item.due, $sformatf(
              "seq %0d left at cycle %0d, expected %0d", item.tag.seq, cycle, item.due));
        status_expected = item.status;
        if (item.step_known && previous_known && foe_fs_tag.seq == previous_seq + 1'b1) begin
          check(foe_fs_nco.freq == previous_freq + NCO_W'(item.step), $sformatf(
                "seq %0d word %h, previous %h plus step %0d",
                foe_fs_tag.seq,
                foe_fs_nco.freq,
                previous_freq,
                item.step
                ));
          step_checks++;
        end
        previous_known = 1'b1;
        previous_freq  = foe_fs_nco.freq;
        previous_seq   = foe_fs_tag.seq;
        if (foe_fs_nco.phase < last_phase[PHASE_W-1:0]) wraps_seen++;
        last_phase = NCO_W'(foe_fs_nco.phase);
        blocks_checked++;
      end
    end
    if (foe_ctrl_status != foe_status_t'(status_expected)) begin
      check(0, $sformatf("status %h expected %h", foe_ctrl_status, status_expected));
    end
    if (expected_queue.size() > 0 && cycle > expected_queue[0].due) begin
      check(0, $sformatf("seq %0d never left", expected_queue[0].tag.seq));
      void'(expected_queue.pop_front());
    end
  endtask

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    eq_foe_valid <= 1'b0;
    cpr_foe_freq.valid <= 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      check(!foe_fs_valid || cycles == 0, "output valid during reset");
    end
    expected_queue.delete();
    pending_queue.delete();
    previous_known = 1'b0;
    foreach (result_valid[i]) result_valid[i] = 1'b0;
    status_expected = '0;
    next_seq <= '0;
    fdb_freq_reset(ctrl_foe_cfg);
    loaded_cfg = ctrl_foe_cfg;
    rst_n <= 1'b1;
  endtask

  // Runs a number of valid blocks with the current idle pattern
  task automatic run_blocks(input int count, input int commit_at);
    int sent;
    sent = 0;
    while (sent < count) begin
      @(negedge clk);
      check_outputs();
      if ($urandom_range(0, 99) >= idle_percent) begin
        drive_cycle(1'b1, sent == commit_at);
        sent++;
      end else begin
        drive_cycle(1'b0, 1'b0);
      end
    end
  endtask

  task automatic drain();
    repeat (LATENCY + 4) begin
      @(negedge clk);
      check_outputs();
      drive_cycle(1'b0, 1'b0);
    end
  endtask

  // Watchdog
  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    passed = 0;
    failed = 0;
    reported = 0;
    cycle = 0;
    seed = 1;
    blocks_sent = 0;
    blocks_checked = 0;
    feedback_sent = 0;
    feedback_nonzero = 0;
    wraps_seen = 0;
    step_checks = 0;
    previous_known = 1'b0;
    last_phase = '0;
    idle_percent = 20;
    drop_feedback_percent = 3;
    report_limit = 10;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("report=%d", report_limit));
    process::self().srandom(seed);
    if (fdb_init(LANES) != 0) $fatal(1, "model does not take LANES = %0d", LANES);
    fdb_gen_init(LANES, seed);
    fdb_gen_frame(int'(FMT_16QAM), 32);
    fdb_gen_channel(0, 20.0, 1.0, 0, 0, 0);
    fdb_gen_phase(0.1, 0.0, 0.0);

    rst_n = 1'b0;
    eq_foe_valid = 1'b0;
    cpr_foe_freq = '0;
    ctrl_foe_cfg = make_cfg(WORD_PLUS_4GHZ, 1'b0, 0);
    status_expected = '0;
    next_seq = '0;
    repeat (3) @(negedge clk);
    apply_reset(2);

    // NCO wrap at the top of the range, then at the bottom, tracking off
    fdb_gen_phase(0.1, -0.0937, 0.0);
    run_blocks(150, -1);
    ctrl_foe_cfg = make_cfg(WORD_MINUS_4GHZ, 1'b0, 0);
    fdb_gen_phase(0.3, 0.0937, 0.0);
    run_blocks(150, 7);
    check(wraps_seen > 10, $sformatf("phase wrapped only %0d times", wraps_seen));

    // Tracking on driven errors, several gains, with commits changing them
    ctrl_foe_cfg = make_cfg(WORD_PLUS_4GHZ, 1'b1, 0);
    run_blocks(300, 3);
    ctrl_foe_cfg = make_cfg(WORD_MINUS_4GHZ, 1'b1, 4);
    idle_percent = 60;
    run_blocks(300, 0);

    // Frequency word crossing ±2^31
    ctrl_foe_cfg = make_cfg(32'sh7FFF_F000, 1'b1, 1);
    idle_percent = 10;
    run_blocks(200, 5);
    ctrl_foe_cfg = make_cfg(-32'sh7FFF_F000, 1'b1, 2);
    run_blocks(200, 5);

    // Reset in mid-traffic with results in flight, then random gains and idles
    for (int round = 0; round < 16; round++) begin
      ctrl_foe_cfg = make_cfg(32'($urandom), 1'($urandom_range(0, 3) != 0), $urandom_range(0, 12));
      idle_percent = $urandom_range(0, 80);
      run_blocks($urandom_range(50, 400), $urandom_range(0, 60));
      if (round % 2 == 1) begin
        @(negedge clk);
        check_outputs();
        apply_reset($urandom_range(1, 5));
      end
    end

    // Track off again, the integrator must read zero at once
    ctrl_foe_cfg = make_cfg(32'sd12345, 1'b0, 3);
    run_blocks(100, 0);
    drain();

    check(fdb_model_errors() == 0, $sformatf("model reported %0d errors", fdb_model_errors()));
    check(blocks_checked > 1500, $sformatf("only %0d blocks checked", blocks_checked));
    check(step_checks > 1000, $sformatf("only %0d integrator steps checked", step_checks));
    check(feedback_nonzero > 100, $sformatf("only %0d non-zero results", feedback_nonzero));
    $display("tb_freq: LANES %0d seed %0d, %0d blocks, %0d results, %0d phase wraps, %0d steps",
             LANES, seed, blocks_checked, feedback_sent, wraps_seen, step_checks);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_freq failed");
    $finish;
  end

endmodule
