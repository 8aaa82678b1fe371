// Frequency offset estimator driven at its own inputs inside the slice, included in tb_top

  localparam int FREQ_BLOCK_W = $bits(symbol_block_t);
  localparam int FREQ_CFG_W = $bits(foe_cfg_t);
  localparam int FREQ_NCO_W = $bits(nco_tag_t);
  localparam int FREQ_STATUS_W = $bits(foe_status_t);
  localparam int FREQ_FB_W = $bits(freq_fb_t);
  localparam int FREQ_LATENCY = 9;

  // Frequency words for ±4 GHz at 42.67 GBd, 4e9 / 42.67e9 · 2^32
  localparam logic signed [NCO_W-1:0] FREQ_WORD_PLUS_4GHZ = 32'sd402622394;
  localparam logic signed [NCO_W-1:0] FREQ_WORD_MINUS_4GHZ = -32'sd402622394;

  import "DPI-C" function void fdb_freq_reset(input bit [FREQ_CFG_W-1:0] cfg);
  import "DPI-C" function void fdb_freq_feedback(input bit [FREQ_FB_W-1:0] feedback);
  import "DPI-C" function void fdb_freq_block(
    input bit [FREQ_BLOCK_W-1:0] block,
    input int tag,
    input bit [FREQ_CFG_W-1:0] cfg,
    output bit [FREQ_BLOCK_W-1:0] out_block,
    output bit [FREQ_NCO_W-1:0] out_nco,
    output bit [FREQ_STATUS_W-1:0] out_status
  );

  typedef struct {
    bit [FREQ_BLOCK_W-1:0] block;
    block_tag_t tag;
    bit [FREQ_NCO_W-1:0] nco;
    bit [FREQ_STATUS_W-1:0] status;
    longint due;
    bit step_known;
    longint step;
  } freq_expected_t;

  typedef struct {
    logic [SEQ_W-1:0]   seq;
    logic signed [23:0] error;
  } freq_pending_t;

  // Unit inputs, forced onto the instance ports
  logic freq_in_valid;
  symbol_block_t freq_in_block;
  block_tag_t freq_in_tag;
  freq_fb_t freq_in_feedback;
  foe_cfg_t freq_cfg;

  int freq_blocks_checked;
  int freq_feedback_sent;
  int freq_feedback_nonzero;
  int freq_wraps_seen;
  int freq_rail_holds;
  int freq_step_checks;
  int freq_idle_percent;
  int freq_drop_feedback_percent;
  logic [SEQ_W-1:0] freq_next_seq;
  freq_expected_t freq_expected_queue[$];
  freq_pending_t freq_pending_queue[$];
  bit [FREQ_STATUS_W-1:0] freq_status_expected;
  bit [NCO_W-1:0] freq_last_phase;
  bit freq_result_valid[1024];
  longint freq_result_error[1024];
  bit freq_previous_known;
  logic [NCO_W-1:0] freq_previous_freq;
  logic [SEQ_W-1:0] freq_previous_seq;
  foe_cfg_t freq_loaded_cfg;
  bit freq_active;
  int freq_left;
  int freq_sent;
  int freq_commit_at;

  function automatic foe_cfg_t freq_make_cfg(input logic signed [NCO_W-1:0] base, input bit track,
                                             input int ki_shift);
    foe_cfg_t cfg;
    cfg = '0;
    cfg.freq_base = base;
    cfg.track_enable = track;
    cfg.ki_shift = 5'(ki_shift);
    // Random search settings start and restart searches that never land within
    // this test, so the capture and engine run beside the tracking loop
    cfg.search_start = 1'($urandom_range(0, 1));
    cfg.search_coarse = 24'($urandom);
    cfg.search_fine = 24'($urandom);
    return cfg;
  endfunction

  function automatic bit freq_inside_rails(input longint word);
    return word > -(longint'(1) <<< (NCO_W - 1)) && word < (longint'(1) <<< (NCO_W - 1)) - 1;
  endfunction

  // Results for blocks that entered, in block order, some never sent
  function automatic void freq_queue_feedback(input logic [SEQ_W-1:0] seq);
    freq_pending_t item;
    int kind;
    if ($urandom_range(0, 99) < freq_drop_feedback_percent) return;
    item.seq = seq;
    kind = $urandom_range(0, 9);
    if (kind == 0) item.error = 24'sh7FFFFF;
    else if (kind == 1) item.error = -24'sh800000;
    else if (kind < 5) item.error = 24'($urandom);
    else item.error = 24'($signed($urandom_range(0, 4000)) - 2000);
    freq_pending_queue.push_back(item);
  endfunction

  task automatic freq_drive_cycle(input bit send_block, input bit commit);
    bit [FREQ_BLOCK_W-1:0] block_bits;
    bit [FREQ_BLOCK_W-1:0] out_bits;
    bit [FREQ_NCO_W-1:0] nco_bits;
    bit [FREQ_STATUS_W-1:0] status_bits;
    block_tag_t tag;
    freq_expected_t item;
    freq_fb_t feedback;
    bit send_feedback;

    // Feedback, forced out when its target block is about to enter
    feedback = '0;
    send_feedback = 0;
    if (freq_pending_queue.size() > 0) begin
      logic [SEQ_W-1:0] target;
      target = freq_pending_queue[0].seq + SEQ_W'(DELAY_FREQ);
      if ((send_block && freq_next_seq == target) || $urandom_range(0, 99) < 30) send_feedback = 1;
    end
    if (send_feedback) begin
      feedback.valid = 1'b1;
      feedback.seq   = freq_pending_queue[0].seq;
      feedback.error = freq_pending_queue[0].error;
      void'(freq_pending_queue.pop_front());
      fdb_freq_feedback(feedback);
      freq_result_valid[feedback.seq+SEQ_W'(DELAY_FREQ)] = 1'b1;
      freq_result_error[feedback.seq+SEQ_W'(DELAY_FREQ)] = longint'(feedback.error);
      freq_feedback_sent++;
      if (feedback.error != 0) freq_feedback_nonzero++;
    end else begin
      feedback.seq   = SEQ_W'($urandom);
      feedback.error = 24'($urandom);
    end
    freq_in_feedback <= feedback;

    if (send_block) begin
      void'(fdb_gen_block(block_bits, int'(freq_next_seq)));
      tag.seq = freq_next_seq;
      tag.commit = commit;
      tag.drop = 1'b0;
      fdb_freq_block(block_bits, int'(tag), freq_cfg, out_bits, nco_bits, status_bits);
      item.block = out_bits;
      item.tag = tag;
      item.nco = nco_bits;
      item.status = status_bits;
      item.due = cycle + longint'(FREQ_LATENCY);
      // With tracking on and no marker the word moves by exactly round(e, ki_shift)
      if (commit) freq_loaded_cfg = freq_cfg;
      item.step_known = freq_loaded_cfg.track_enable && !commit;
      item.step = 0;
      if (freq_result_valid[freq_next_seq]) begin
        longint error;
        int shift;
        error = freq_result_error[freq_next_seq];
        shift = int'(freq_loaded_cfg.ki_shift);
        item.step = shift == 0 ? error : (error + (longint'(1) <<< (shift - 1))) >>> shift;
      end
      freq_result_valid[freq_next_seq] = 1'b0;
      freq_expected_queue.push_back(item);
      freq_in_valid <= 1'b1;
      freq_in_block <= symbol_block_t'(block_bits);
      freq_in_tag   <= tag;
      freq_queue_feedback(freq_next_seq);
      freq_next_seq <= freq_next_seq + 1'b1;
    end else begin
      freq_in_valid <= 1'b0;
      freq_in_block <= symbol_block_t'(FREQ_BLOCK_W'({(FREQ_BLOCK_W / 32 + 1) {$urandom}}));
      freq_in_tag   <= block_tag_t'($urandom);
    end
  endtask

  task automatic freq_check_outputs();
    if (dut.u_freq.foe_fs_valid) begin
      if (freq_expected_queue.size() == 0) begin
        check(0, "FOE output block with none expected");
      end else begin
        freq_expected_t item;
        nco_tag_t nco;
        item = freq_expected_queue.pop_front();
        nco  = dut.u_freq.foe_fs_nco;
        check(dut.u_freq.foe_fs_block == symbol_block_t'(item.block), $sformatf(
              "FOE block seq %0d differs", item.tag.seq));
        check(dut.u_freq.foe_fs_tag == item.tag, $sformatf(
              "FOE tag %h expected %h", dut.u_freq.foe_fs_tag, item.tag));
        check(nco == nco_tag_t'(item.nco), $sformatf(
              "FOE nco seq %0d: %h expected %h", item.tag.seq, nco, item.nco));
        check(cycle == item.due, $sformatf(
              "FOE seq %0d left at cycle %0d, expected %0d", item.tag.seq, cycle, item.due));
        freq_status_expected = item.status;
        // The word saturates at the ends of its range, so the step is checked
        // only from a word off the rails and while the sum stays inside them
        if (item.step_known && freq_previous_known &&
            dut.u_freq.foe_fs_tag.seq == freq_previous_seq + 1'b1 &&
            freq_inside_rails(longint'($signed(freq_previous_freq)) + item.step) &&
            freq_inside_rails(longint'($signed(freq_previous_freq)))) begin
          check(nco.freq == freq_previous_freq + NCO_W'(item.step), $sformatf(
                "FOE seq %0d word %h, previous %h plus step %0d",
                dut.u_freq.foe_fs_tag.seq,
                nco.freq,
                freq_previous_freq,
                item.step
                ));
          freq_step_checks++;
        end
        freq_previous_known = 1'b1;
        freq_previous_freq  = nco.freq;
        freq_previous_seq   = dut.u_freq.foe_fs_tag.seq;
        if (nco.phase < freq_last_phase[PHASE_W-1:0]) freq_wraps_seen++;
        if (!freq_inside_rails(longint'($signed(nco.freq)))) freq_rail_holds++;
        freq_last_phase = NCO_W'(nco.phase);
        freq_blocks_checked++;
      end
    end else begin
      // The start and done pulses come only with an output block, the word holds
      foe_status_t held;
      held = foe_status_t'(freq_status_expected);
      held.search_started = 1'b0;
      held.search_done = 1'b0;
      freq_status_expected = FREQ_STATUS_W'(held);
    end
    if (dut.u_freq.foe_ctrl_status != foe_status_t'(freq_status_expected)) begin
      check(0, $sformatf("FOE status %h expected %h", dut.u_freq.foe_ctrl_status,
                         freq_status_expected));
    end
    if (freq_expected_queue.size() > 0 && cycle > freq_expected_queue[0].due) begin
      check(0, $sformatf("FOE seq %0d never left", freq_expected_queue[0].tag.seq));
      void'(freq_expected_queue.pop_front());
    end
  endtask

  // Slice reset from the pin, held until the unit's synchronized reset releases
  task automatic freq_reset(input int cycles);
    freq_active = 1'b0;
    freq_in_valid <= 1'b0;
    freq_in_feedback.valid <= 1'b0;
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      check(dut.u_freq.foe_fs_valid !== 1'b1, "FOE output valid during reset");
    end
    freq_expected_queue.delete();
    freq_pending_queue.delete();
    freq_previous_known = 1'b0;
    foreach (freq_result_valid[i]) freq_result_valid[i] = 1'b0;
    freq_status_expected = '0;
    freq_next_seq <= '0;
    fdb_freq_reset(freq_cfg);
    freq_loaded_cfg = freq_cfg;
    rst_n = 1'b1;
    while (dut.u_freq.rst_n !== 1'b1) begin
      @(negedge clk);
      check(dut.u_freq.foe_fs_valid !== 1'b1, "FOE output valid during reset");
    end
    // The copy loads the forced configuration in the first cycle after reset, as the model's
    // reset does, so the configuration holds through that cycle
    @(negedge clk);
    freq_active = 1'b1;
  endtask

  // One cycle of the unit's traffic per clock while the test runs, so the per-cycle code is
  // generated once rather than at every call below
  always @(negedge clk) begin
    if (freq_active) begin
      freq_check_outputs();
      if (freq_left > 0 && $urandom_range(0, 99) >= freq_idle_percent) begin
        freq_drive_cycle(1'b1, freq_sent == freq_commit_at);
        freq_sent++;
        freq_left--;
      end else begin
        freq_drive_cycle(1'b0, 1'b0);
      end
    end
  end

  task automatic freq_run_blocks(input int count, input int commit_at);
    freq_sent = 0;
    freq_commit_at = commit_at;
    freq_left = count;
    wait (freq_left == 0);
  endtask

  task automatic freq_drain();
    repeat (FREQ_LATENCY + 4) @(negedge clk);
  endtask

  // NCO wrap at ±4 GHz, tracking on driven results at several gains, the word held at ±2^31,
  // resets with results in flight and tracking switched off again
  task automatic test_freq();
    freq_blocks_checked = 0;
    freq_feedback_sent = 0;
    freq_feedback_nonzero = 0;
    freq_wraps_seen = 0;
    freq_step_checks = 0;
    freq_previous_known = 1'b0;
    freq_last_phase = '0;
    freq_idle_percent = 20;
    freq_drop_feedback_percent = 3;
    check(fdb_init(LANES) == 0, "block model accepts the build size");
    fdb_gen_init(LANES, seed);
    fdb_gen_frame(int'(FMT_16QAM), 32);
    fdb_gen_channel(0, 20.0, 1.0, 0, 0, 0);
    fdb_gen_phase(0.1, 0.0, 0.0);

    freq_in_valid = 1'b0;
    freq_in_feedback = '0;
    freq_in_block = '0;
    freq_in_tag = '0;
    freq_cfg = freq_make_cfg(FREQ_WORD_PLUS_4GHZ, 1'b0, 0);
    freq_status_expected = '0;
    freq_next_seq = '0;
    force dut.u_freq.eq_foe_valid = freq_in_valid;
    force dut.u_freq.eq_foe_block = freq_in_block;
    force dut.u_freq.eq_foe_tag = freq_in_tag;
    force dut.u_freq.cpr_foe_freq = freq_in_feedback;
    force dut.u_freq.ctrl_foe_cfg = freq_cfg;
    force dut.u_freq.ctrl_foe_format = FMT_QPSK;
    // Carrier recovery runs on this traffic, and its feedback must not reach the idle equalizer
    force dut.u_equalizer.cpr_eq_error = '0;
    freq_reset(2);

    // NCO wrap at the top of the range, then at the bottom, tracking off
    fdb_gen_phase(0.1, -0.0937, 0.0);
    freq_run_blocks(150, -1);
    freq_cfg = freq_make_cfg(FREQ_WORD_MINUS_4GHZ, 1'b0, 0);
    fdb_gen_phase(0.3, 0.0937, 0.0);
    freq_run_blocks(150, 7);
    check(freq_wraps_seen > 10, $sformatf("phase wrapped only %0d times", freq_wraps_seen));

    // Tracking on driven results, with commits changing the gain
    freq_cfg = freq_make_cfg(FREQ_WORD_PLUS_4GHZ, 1'b1, 0);
    freq_run_blocks(300, 3);
    freq_cfg = freq_make_cfg(FREQ_WORD_MINUS_4GHZ, 1'b1, 4);
    freq_idle_percent = 60;
    freq_run_blocks(300, 0);

    // Frequency word driven into both ends of its range, where it saturates
    freq_rail_holds = 0;
    freq_cfg = freq_make_cfg(32'sh7FFF_F000, 1'b1, 1);
    freq_idle_percent = 10;
    freq_run_blocks(200, 5);
    freq_cfg = freq_make_cfg(-32'sh7FFF_F000, 1'b1, 2);
    freq_run_blocks(200, 5);
    check(freq_rail_holds > 0, "frequency word never reached either end of its range");

    // Resets in mid-traffic with results in flight, random gains and idles
    for (int round = 0; round < 16; round++) begin
      freq_cfg = freq_make_cfg(32'($urandom), 1'($urandom_range(0, 3) != 0),
                               $urandom_range(0, 12));
      freq_idle_percent = $urandom_range(0, 80);
      freq_run_blocks($urandom_range(50, 400), $urandom_range(0, 60));
      if (round % 2 == 1) begin
        @(negedge clk);
        freq_reset($urandom_range(1, 5));
      end
    end

    // Tracking off again, the integrator reads zero at once
    freq_cfg = freq_make_cfg(32'sd12345, 1'b0, 3);
    freq_run_blocks(100, 0);
    freq_drain();
    freq_active = 1'b0;

    release dut.u_freq.ctrl_foe_format;
    release dut.u_freq.eq_foe_valid;
    release dut.u_freq.eq_foe_block;
    release dut.u_freq.eq_foe_tag;
    release dut.u_freq.cpr_foe_freq;
    release dut.u_freq.ctrl_foe_cfg;
    release dut.u_equalizer.cpr_eq_error;
    check(fdb_model_errors() == 0, $sformatf("block model reported %0d errors",
                                             fdb_model_errors()));
    check(freq_blocks_checked > 1500, $sformatf("only %0d blocks checked", freq_blocks_checked));
    check(freq_step_checks > 1000, $sformatf("only %0d integrator steps checked",
                                             freq_step_checks));
    check(freq_feedback_nonzero > 100, $sformatf("only %0d non-zero results",
                                                 freq_feedback_nonzero));
    $display("freq: %0d blocks, %0d results, %0d phase wraps, %0d steps", freq_blocks_checked,
             freq_feedback_sent, freq_wraps_seen, freq_step_checks);
  endtask
