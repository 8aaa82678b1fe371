// Unit testbench of the demapper
module tb_demapper;
  import fd_pkg::*;

  localparam int BLOCK_W = $bits(symbol_block_t);
  localparam int FORMAT_QPSK = int'(FMT_QPSK);
  localparam int FORMAT_16QAM = int'(FMT_16QAM);
  localparam int FORMAT_64QAM = int'(FMT_64QAM);
  localparam int FRAME_CFG_W = $bits(frame_cfg_t);
  localparam int FRAME_TAG_W = $bits(frame_tag_t);
  localparam int LLR_BLOCK_W = $bits(llr_block_t);
  // Latencies of the unit section, plusargs override them only to study a failure
  int latency_word = 28;
  int latency_done = 24;
  localparam int BLOCKS_PER_FRAME = FRAME_LEN / LANES;
  localparam longint WATCHDOG_CYCLES = 64'd16 * BLOCKS_PER_FRAME + 64'd20000;

  // Model and stimulus
  import "DPI-C" function int fdb_init(input int lanes);
  import "DPI-C" function int fdb_model_errors();
  import "DPI-C" function void fdb_gen_init(
    input int lanes,
    input int seed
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
  import "DPI-C" function void fdb_dm_reset(input bit [FRAME_CFG_W-1:0] cfg);
  import "DPI-C" function int fdb_dm_block(
    input bit [BLOCK_W-1:0] block,
    input int tag,
    input bit [FRAME_TAG_W-1:0] frame,
    input bit [FRAME_CFG_W-1:0] cfg,
    output bit [LLR_BLOCK_W-1:0] out_llr,
    output bit [LANES-1:0] out_mask,
    output int frame_start,
    output int start_lane,
    output int damaged,
    output int commit_done,
    output int payload,
    output int pilots,
    output int headers
  );

  typedef struct {
    llr_block_t llr;
    logic [LANES-1:0] mask;
    logic frame_start;
    logic [LANE_W-1:0] start_lane;
    logic damaged;
    longint due;
  } expected_word_t;

  // One transmitted payload symbol, in the order the FEC must see it
  typedef struct {
    int re[2];
    int im[2];
    int format;
  } payload_t;

  // Clock, reset and the unit
  logic clk = 1'b0;
  logic rst_n;
  logic cpr_dm_valid;
  symbol_block_t cpr_dm_block;
  block_tag_t cpr_dm_tag;
  frame_tag_t cpr_dm_frame;
  frame_cfg_t ctrl_dm_frame_cfg;
  logic dm_fec_valid;
  llr_block_t dm_fec_llr;
  logic [LANES-1:0] dm_fec_lane_mask;
  logic dm_fec_frame_start;
  logic [LANE_W-1:0] dm_fec_start_lane;
  logic dm_fec_damaged;
  dm_status_t dm_ctrl_status;

  always #1 clk = ~clk;

  fd_demapper dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cpr_dm_valid      (cpr_dm_valid),
      .cpr_dm_block      (cpr_dm_block),
      .cpr_dm_tag        (cpr_dm_tag),
      .cpr_dm_frame      (cpr_dm_frame),
      .ctrl_dm_frame_cfg (ctrl_dm_frame_cfg),
      .dm_fec_valid      (dm_fec_valid),
      .dm_fec_llr        (dm_fec_llr),
      .dm_fec_lane_mask  (dm_fec_lane_mask),
      .dm_fec_frame_start(dm_fec_frame_start),
      .dm_fec_start_lane (dm_fec_start_lane),
      .dm_fec_damaged    (dm_fec_damaged),
      .dm_ctrl_status    (dm_ctrl_status)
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
  expected_word_t word_queue[$];
  longint done_queue[$];
  payload_t payload_queue[$];
  frame_cfg_t copy_cfg[2];
  // symbol accounting per polarization, in symbols
  longint symbols_in;
  longint payload_in;
  longint known_in;
  longint payload_out;
  longint model_payload;
  longint model_known;
  int words_checked;
  int flush_words;
  int damaged_words;
  int frame_starts;
  int commit_dones;
  int identity_checks;
  int drops_sent;
  bit trace;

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

  function automatic frame_cfg_t make_cfg(input int format, input int spacing);
    frame_cfg_t cfg;
    // fields of later releases take random values to show they are ignored
    cfg = frame_cfg_t'({($bits(frame_cfg_t) / 32 + 1) {$urandom}});
    cfg.format = format_e'(format);
    cfg.spacing = SPACING_W'(spacing);
    cfg.seed_x = SEED_X_DEFAULT;
    cfg.seed_y = SEED_Y_DEFAULT;
    cfg.noise_shift = 4'($urandom_range(0, 6));
    cfg.llr_shift = 4'($urandom_range(2, 7));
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

  function automatic int spacing_of(input int spacing);
    return spacing < SPACING_MIN ? SPACING_MIN : spacing > SPACING_MAX ? SPACING_MAX : spacing;
  endfunction

  task automatic drive_cycle(input bit send_block, input bit commit, input frame_cfg_t next_cfg);
    bit [BLOCK_W-1:0] block_bits;
    bit [LLR_BLOCK_W-1:0] out_llr;
    bit [LANES-1:0] out_mask;
    frame_tag_t frame;
    block_tag_t tag;
    int index0;
    int frame_start;
    int start_lane;
    int damaged;
    int commit_done;
    int payload;
    int pilots;
    int headers;
    if (send_block) begin
      if (commit) begin
        ctrl_dm_frame_cfg = next_cfg;
        fdb_gen_frame(int'(next_cfg.format), int'(next_cfg.spacing));
        // unlocked, the marked block itself switches
        if (!lock_now) fdb_gen_index(fdb_gen_current_index());
      end
      index0 = fdb_gen_block(block_bits, int'(next_seq));
      tag.seq = next_seq;
      tag.commit = commit;
      tag.drop = drop_next;
      drop_next = 1'b0;
      frame = make_frame(lock_now, lock_now ? index0 : int'(unlocked_index), commit);
      unlocked_index = unlocked_index + INDEX_W'(LANES);
      if (commit) copy_cfg[frame.cfg_epoch] = next_cfg;
      if (lock_now) account_lanes(next_seq, index0, frame);
      if (fdb_dm_block(
              block_bits,
              int'(tag),
              frame,
              ctrl_dm_frame_cfg,
              out_llr,
              out_mask,
              frame_start,
              start_lane,
              damaged,
              commit_done,
              payload,
              pilots,
              headers
          ) != 0) begin
        expected_word_t item;
        item.llr = llr_block_t'(out_llr);
        item.mask = out_mask;
        item.frame_start = frame_start[0];
        item.start_lane = LANE_W'(start_lane);
        item.damaged = damaged[0];
        item.due = cycle + longint'(latency_word);
        word_queue.push_back(item);
      end
      model_payload += longint'(payload);
      model_known += longint'(pilots) + longint'(headers);
      if (commit_done != 0) done_queue.push_back(cycle + longint'(latency_done));
      if (trace)
        $display(
            "trace %0d: in seq %0d lock %0d index %0d commit %0d drop %0d epoch %h cfg_epoch %0d word %0d done %0d",
            cycle,
            tag.seq,
            frame.lock,
            frame.index,
            tag.commit,
            tag.drop,
            frame.epoch,
            frame.cfg_epoch,
            word_queue.size(),
            commit_done
        );
      cpr_dm_valid <= 1'b1;
      cpr_dm_block <= symbol_block_t'(block_bits);
      cpr_dm_tag <= tag;
      cpr_dm_frame <= frame;
      next_seq <= next_seq + 1'b1;
    end else begin
      cpr_dm_valid <= 1'b0;
      cpr_dm_block <= symbol_block_t'(BLOCK_W'({(BLOCK_W / 32 + 1) {$urandom}}));
      cpr_dm_tag   <= block_tag_t'($urandom);
      cpr_dm_frame <= frame_tag_t'(FRAME_TAG_W'({(FRAME_TAG_W / 32 + 1) {$urandom}}));
    end
  endtask

  // Lanes by the copy each one selects
  function automatic void account_lanes(input logic [SEQ_W-1:0] seq, input int index0,
                                        input frame_tag_t frame);
    for (int l = 0; l < LANES; l++) begin
      int index;
      frame_cfg_t cfg;
      bit known;
      index = (index0 + l) % FRAME_LEN;
      cfg   = copy_cfg[frame.epoch[l]];
      symbols_in++;
      known = index < HEADER_LEN || ((index - HEADER_LEN) % spacing_of(int'(cfg.spacing))) == 0;
      if (known) begin
        known_in++;
      end else begin
        payload_t item;
        payload_in++;
        for (int p = 0; p < 2; p++) begin
          item.re[p] = fdb_gen_tx(int'(seq), p, l, 0);
          item.im[p] = fdb_gen_tx(int'(seq), p, l, 1);
        end
        item.format = int'(cfg.format);
        payload_queue.push_back(item);
      end
    end
  endfunction

  // Hard decisions of a 64QAM symbol against the label of its transmitted levels.
  // Every level lies u away from the decision thresholds of all three bits, far
  // above the test noise, so a wrong or zero field is an error.
  function automatic void check_64qam(input llr_symbol_t llr, input int re, input int im,
                                      input int pol);
    int coordinate[2];
    coordinate[0] = re;
    coordinate[1] = im;
    for (int d = 0; d < 2; d++) begin
      int magnitude;
      bit [2:0] label;
      magnitude = coordinate[d] < 0 ? -coordinate[d] : coordinate[d];
      label[0]  = coordinate[d] < 0;
      label[1]  = magnitude > 2 * UNIT_64QAM && magnitude < 6 * UNIT_64QAM;
      label[2]  = magnitude > 4 * UNIT_64QAM;
      for (int b = 0; b < 3; b++) begin
        check((llr[3*d+b] < 0) == label[b] && llr[3*d+b] != 0, $sformatf(
              "64QAM pol %0d dimension %0d bit %0d: field %0d for coordinate %0d",
              pol,
              d,
              b,
              llr[3*d+b],
              coordinate[d]
              ));
      end
    end
  endfunction

  // The hard decision of each used LLR field must give the transmitted label
  function automatic void identity_check(input llr_symbol_t llr, input int re, input int im,
                                         input int format, input int pol);
    int coordinate[2];
    coordinate[0] = re;
    coordinate[1] = im;
    if (format == FORMAT_64QAM) begin
      check_64qam(llr, re, im, pol);
    end else if (format == FORMAT_16QAM) begin
      for (int d = 0; d < 2; d++) begin
        bit sign_bit;
        bit amplitude_bit;
        sign_bit = coordinate[d] < 0;
        amplitude_bit = coordinate[d] > UNIT_16QAM || coordinate[d] < -UNIT_16QAM;
        check(
            (llr[2*d] < 0) == sign_bit && llr[2*d] != 0 && (llr[2*d+1] < 0) == amplitude_bit
              && llr[2*d+1] != 0,
            $sformatf(
            "16QAM pol %0d dimension %0d: fields %0d %0d for coordinate %0d",
            pol,
            d,
            llr[2*d],
            llr[2*d+1],
            coordinate[d]
            ));
      end
      check(llr[4] == 0 && llr[5] == 0, "16QAM unused fields");
    end else begin
      check((llr[0] < 0) == (re < 0) && (llr[1] < 0) == (im < 0) && llr[0] != 0 && llr[1] != 0,
            $sformatf("QPSK pol %0d: fields %0d %0d for %0d %0d", pol, llr[0], llr[1], re, im));
      check(llr[2] == 0 && llr[3] == 0 && llr[4] == 0 && llr[5] == 0, "QPSK unused fields");
    end
    identity_checks++;
  endfunction

  task automatic check_outputs();
    bit done_expected;
    if (trace) begin
      if (dm_fec_valid || dm_ctrl_status != '0)
        $display(
            "trace %0d: out valid %0d mask %h start %0d lane %0d damaged %0d status %b x0 %h",
            cycle,
            dm_fec_valid,
            dm_fec_lane_mask,
            dm_fec_frame_start,
            dm_fec_start_lane,
            dm_fec_damaged,
            dm_ctrl_status,
            dm_fec_llr.x[0]
        );
      if (word_queue.size() > 0)
        $display(
            "trace %0d: next expected due %0d mask %h start %0d x0 %h",
            cycle,
            word_queue[0].due,
            word_queue[0].mask,
            word_queue[0].frame_start,
            word_queue[0].llr.x[0]
        );
    end
    done_expected = done_queue.size() > 0 && done_queue[0] == cycle;
    if (done_expected) void'(done_queue.pop_front());
    check(dm_ctrl_status.commit_done == done_expected, $sformatf(
          "commit_done %0d, expected %0d", dm_ctrl_status.commit_done, done_expected));
    if (done_expected) commit_dones++;
    if (done_queue.size() > 0 && done_queue[0] < cycle) begin
      check(0, "commit_done schedule lost");
      void'(done_queue.pop_front());
    end
    if (dm_fec_valid) begin
      if (word_queue.size() == 0) begin
        check(0, "output word with none expected");
      end else begin
        expected_word_t item;
        bit llr_ok;
        item   = word_queue.pop_front();
        llr_ok = 1'b1;
        for (int l = 0; l < LANES; l++) begin
          if (item.mask[l]) begin
            if (dm_fec_llr.x[l] != item.llr.x[l] || dm_fec_llr.y[l] != item.llr.y[l]) llr_ok = 0;
          end
        end
        check(llr_ok, "LLRs differ");
        check(dm_fec_lane_mask == item.mask, $sformatf(
              "lane mask %h expected %h", dm_fec_lane_mask, item.mask));
        check(
            dm_fec_frame_start == item.frame_start && (!item.frame_start ||
              dm_fec_start_lane == item.start_lane),
            $sformatf(
            "frame start %0d lane %0d, expected %0d lane %0d",
            dm_fec_frame_start,
            dm_fec_start_lane,
            item.frame_start,
            item.start_lane
            ));
        check(dm_fec_damaged == item.damaged, $sformatf(
              "damaged %0d expected %0d", dm_fec_damaged, item.damaged));
        check(dm_ctrl_status.frame_out == item.frame_start, "frame_out not with the frame start");
        check(cycle == item.due, $sformatf("word left at cycle %0d, expected %0d", cycle, item.due
              ));
        if (item.mask != '1) flush_words++;
        if (item.damaged) damaged_words++;
        if (item.frame_start) frame_starts++;
        words_checked++;
        // accounting and identity, on what the unit sent
        for (int l = 0; l < LANES; l++) begin
          if (dm_fec_lane_mask[l]) begin
            payload_out++;
            if (payload_queue.size() == 0) begin
              check(0, "more payload symbols out than in");
            end else begin
              payload_t symbol;
              symbol = payload_queue.pop_front();
              identity_check(dm_fec_llr.x[l], symbol.re[0], symbol.im[0], symbol.format, 0);
              identity_check(dm_fec_llr.y[l], symbol.re[1], symbol.im[1], symbol.format, 1);
            end
          end
        end
      end
    end else begin
      check(dm_ctrl_status.frame_out == 1'b0, "frame_out without a word");
    end
    if (word_queue.size() > 0 && cycle > word_queue[0].due) begin
      check(0, "an expected word never left");
      void'(word_queue.pop_front());
    end
  endtask

  // Symbols in equal header plus pilots plus payload out, once the buffer is flushed
  function automatic void accounting(input string where);
    check(
        payload_queue.size() == 0 && payload_out == payload_in && known_in + payload_out ==
          symbols_in && model_payload == payload_in && model_known == known_in,
        $sformatf(
        "%s: %0d symbols in, %0d known, %0d payload in, %0d payload out, %0d left, model %0d and %0d",
        where,
        symbols_in,
        known_in,
        payload_in,
        payload_out,
        payload_queue.size(),
        model_payload,
        model_known
        ));
    $display("tb_demapper: %s %0d symbols, %0d header and pilots, %0d payload", where, symbols_in,
             known_in, payload_out);
    symbols_in = 0;
    known_in = 0;
    payload_in = 0;
    payload_out = 0;
    model_payload = 0;
    model_known = 0;
  endfunction

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    cpr_dm_valid <= 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      check(!dm_fec_valid && dm_ctrl_status == '0, "output during reset");
    end
    word_queue.delete();
    done_queue.delete();
    payload_queue.delete();
    symbols_in = 0;
    known_in = 0;
    payload_in = 0;
    payload_out = 0;
    model_payload = 0;
    model_known = 0;
    next_seq <= '0;
    drop_next = 1'b0;
    epoch_state = 1'b0;
    newest_state = 1'b0;
    copy_cfg[0] = ctrl_dm_frame_cfg;
    copy_cfg[1] = ctrl_dm_frame_cfg;
    fdb_dm_reset(ctrl_dm_frame_cfg);
    // both copies now hold the active configuration, so the stream takes it at once
    fdb_gen_frame(int'(ctrl_dm_frame_cfg.format), int'(ctrl_dm_frame_cfg.spacing));
    fdb_gen_index(fdb_gen_current_index());
    rst_n <= 1'b1;
  endtask

  task automatic run_blocks(input int count);
    int sent;
    sent = 0;
    while (sent < count) begin
      @(negedge clk);
      check_outputs();
      if ($urandom_range(0, 99) >= idle_percent) begin
        drive_cycle(1'b1, 1'b0, ctrl_dm_frame_cfg);
        sent++;
      end else begin
        drive_cycle(1'b0, 1'b0, ctrl_dm_frame_cfg);
      end
    end
  endtask

  task automatic commit_block(input frame_cfg_t next_cfg);
    @(negedge clk);
    check_outputs();
    drive_cycle(1'b1, 1'b1, next_cfg);
  endtask

  task automatic drain();
    repeat (latency_word + 4) begin
      @(negedge clk);
      check_outputs();
      drive_cycle(1'b0, 1'b0, ctrl_dm_frame_cfg);
    end
  endtask

  // Runs from just before a frame start to just before the next, locked
  task automatic locked_frame(input frame_cfg_t cfg, input int lead_blocks);
    lock_now = 1'b0;
    run_blocks(2);
    commit_block(cfg);
    fdb_gen_index((FRAME_LEN - lead_blocks * LANES - $urandom_range(0, LANES - 1)) % FRAME_LEN);
    lock_now = 1'b1;
    run_blocks(BLOCKS_PER_FRAME);
    lock_now = 1'b0;
    run_blocks(2);
    drain();
  endtask

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    int spacings[$];
    frame_cfg_t cfg;
    passed = 0;
    failed = 0;
    reported = 0;
    report_limit = 10;
    cycle = 0;
    seed = 1;
    idle_percent = 20;
    lock_now = 1'b0;
    drop_next = 1'b0;
    epoch_state = 1'b0;
    newest_state = 1'b0;
    unlocked_index = '0;
    words_checked = 0;
    flush_words = 0;
    damaged_words = 0;
    frame_starts = 0;
    commit_dones = 0;
    identity_checks = 0;
    drops_sent = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("report=%d", report_limit));
    trace = $test$plusargs("trace");
    void'($value$plusargs("latency_word=%d", latency_word));
    void'($value$plusargs("latency_done=%d", latency_done));
    process::self().srandom(seed);
    if (fdb_init(LANES) != 0) $fatal(1, "model does not take LANES = %0d", LANES);
    fdb_gen_init(LANES, seed);
    fdb_gen_channel(0, 20.0, 1.0, 0, 0, 0);
    fdb_gen_phase(0.0, 0.0, 0.0);

    ctrl_dm_frame_cfg = make_cfg(FORMAT_QPSK, 16);
    fdb_gen_frame(FORMAT_QPSK, 16);
    rst_n = 1'b0;
    cpr_dm_valid = 1'b0;
    next_seq = '0;
    repeat (3) @(negedge clk);
    apply_reset(2);

    // One whole frame at each spacing, QPSK and 16QAM, accounting over each
    spacings = '{16, 32, 100, 128};
    foreach (spacings[i]) begin
      cfg = make_cfg(i % 2 == 0 ? FORMAT_QPSK : FORMAT_16QAM, spacings[i]);
      idle_percent = $urandom_range(0, 50);
      locked_frame(cfg, $urandom_range(1, 4));
      accounting($sformatf("S = %0d", spacings[i]));
    end

    // One whole 64QAM frame
    cfg = make_cfg(FORMAT_64QAM, 48);
    idle_percent = $urandom_range(0, 50);
    locked_frame(cfg, $urandom_range(1, 4));
    accounting("64QAM frame");

    // Format and spacing change by a commit while locked, landing on the frame start
    cfg = make_cfg(FORMAT_16QAM, 48);
    lock_now = 1'b0;
    run_blocks(2);
    commit_block(cfg);
    fdb_gen_index((FRAME_LEN - 40 * LANES - 3) % FRAME_LEN);
    lock_now = 1'b1;
    run_blocks(20);
    commit_block(make_cfg(FORMAT_64QAM, 16));
    run_blocks(40);
    commit_block(make_cfg(3, 128));
    run_blocks(BLOCKS_PER_FRAME / 4);
    lock_now = 1'b0;
    run_blocks(2);
    drain();
    accounting("commits while locked");

    // Drops mark the rest of their frame, the next frame is clean
    cfg = make_cfg(FORMAT_16QAM, 64);
    lock_now = 1'b0;
    run_blocks(2);
    commit_block(cfg);
    fdb_gen_index((FRAME_LEN - 300 * LANES) % FRAME_LEN);
    lock_now = 1'b1;
    run_blocks(100);
    for (int k = 0; k < 2; k++) begin
      fdb_gen_skip();
      drop_next = 1'b1;
      drops_sent++;
      run_blocks(60);
    end
    // a drop of the last block of the frame, so the next block starts the frame
    while (fdb_gen_current_index() != FRAME_LEN - LANES) run_blocks(1);
    fdb_gen_skip();
    drop_next = 1'b1;
    drops_sent++;
    run_blocks(BLOCKS_PER_FRAME / 8);
    fdb_gen_skip();
    drop_next = 1'b1;
    drops_sent++;
    run_blocks(BLOCKS_PER_FRAME / 8);
    lock_now = 1'b0;
    run_blocks(2);
    drain();
    check(damaged_words > 0, "no damaged word after drops");
    accounting("drops");

    // Reset in mid-traffic, with words in the buffer and a commit pending
    cfg = make_cfg(FORMAT_QPSK, 24);
    commit_block(cfg);
    fdb_gen_index($urandom_range(0, FRAME_LEN - 1));
    lock_now = 1'b1;
    run_blocks(50);
    commit_block(make_cfg(FORMAT_16QAM, 24));
    run_blocks(3);
    apply_reset($urandom_range(1, 5));
    lock_now = 1'b1;
    idle_percent = 70;
    run_blocks(200);
    lock_now = 1'b0;
    run_blocks(2);
    drain();
    accounting("after a reset");

    check(flush_words > 3, $sformatf("only %0d flush words", flush_words));
    check(frame_starts >= 4, $sformatf("only %0d frame start words", frame_starts));
    check(commit_dones > 6, $sformatf("only %0d commit_done pulses", commit_dones));
    check(fdb_model_errors() == 0, $sformatf("model reported %0d errors", fdb_model_errors()));
    $display(
        "tb_demapper: LANES %0d seed %0d, %0d words, %0d flushes, %0d damaged, %0d frame starts, %0d commits done, %0d symbols decided",
        LANES, seed, words_checked, flush_words, damaged_words, frame_starts, commit_dones,
        identity_checks);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_demapper failed");
    $finish;
  end

endmodule
