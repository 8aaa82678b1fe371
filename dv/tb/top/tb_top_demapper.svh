// Demapper driven at its own inputs inside the slice, its words followed to the FEC port,
// included in tb_top

  localparam int DEMAP_FRAME_CFG_W = $bits(frame_cfg_t);
  localparam int DEMAP_FRAME_TAG_W = $bits(frame_tag_t);
  localparam int DEMAP_LLR_BLOCK_W = $bits(llr_block_t);
  localparam int DEMAP_LATENCY_WORD = 28;
  localparam int DEMAP_LATENCY_DONE = 24;

  import "DPI-C" function void fdb_dm_reset(input bit [DEMAP_FRAME_CFG_W-1:0] cfg);
  import "DPI-C" function int fdb_dm_block(
    input bit [UNITS_BLOCK_W-1:0] block,
    input int tag,
    input bit [DEMAP_FRAME_TAG_W-1:0] frame,
    input bit [DEMAP_FRAME_CFG_W-1:0] cfg,
    output bit [DEMAP_LLR_BLOCK_W-1:0] out_llr,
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
  } demap_word_t;

  // One transmitted payload symbol, in the order the FEC must see it
  typedef struct {
    int re[2];
    int im[2];
    int format;
  } demap_payload_t;

  // Unit inputs, forced onto the instance ports
  logic demap_in_valid;
  symbol_block_t demap_in_block;
  block_tag_t demap_in_tag;
  frame_tag_t demap_in_frame;
  frame_cfg_t demap_cfg;

  int demap_idle_percent;
  bit demap_lock_now;
  bit demap_drop_next;
  bit demap_epoch_state;
  bit demap_newest_state;
  logic [SEQ_W-1:0] demap_next_seq;
  logic [INDEX_W-1:0] demap_unlocked_index;
  demap_word_t demap_word_queue[$];
  demap_word_t demap_port_queue[$];
  longint demap_done_queue[$];
  demap_payload_t demap_payload_queue[$];
  frame_cfg_t demap_copy_cfg[2];
  longint demap_symbols_in;
  longint demap_payload_in;
  longint demap_known_in;
  longint demap_payload_out;
  longint demap_model_payload;
  longint demap_model_known;
  int demap_words_checked;
  int demap_port_words;
  int demap_flush_words;
  int demap_damaged_words;
  int demap_frame_starts;
  int demap_commit_dones;
  int demap_identity_checks;
  int demap_drops_sent;
  bit demap_running;
  int demap_left;
  bit demap_commit_next;
  frame_cfg_t demap_next_cfg;

  function automatic frame_cfg_t demap_make_cfg(input int format, input int spacing);
    frame_cfg_t cfg;
    // Fields the demapper does not read take random values to show they are ignored
    cfg = frame_cfg_t'({($bits(frame_cfg_t) / 32 + 1) {$urandom}});
    cfg.blind = 1'b0;
    cfg.format = format_e'(format);
    cfg.spacing = SPACING_W'(spacing);
    cfg.seed_x = SEED_X_DEFAULT;
    cfg.seed_y = SEED_Y_DEFAULT;
    cfg.noise_shift = 4'($urandom_range(0, 6));
    cfg.llr_shift = 4'($urandom_range(2, 7));
    return cfg;
  endfunction

  // Frame sideband as the frame synchronizer builds it
  function automatic frame_tag_t demap_make_frame(input bit lock, input int index,
                                                  input bit commit);
    frame_tag_t frame;
    int start;
    frame.lock = lock;
    frame.index = INDEX_W'(index);
    frame.cfg_epoch = !demap_newest_state;
    if (commit) demap_newest_state = !demap_newest_state;
    start = (FRAME_LEN - index) % FRAME_LEN;
    if (demap_epoch_state == demap_newest_state) begin
      frame.epoch = {LANES{demap_epoch_state}};
    end else if (!lock) begin
      frame.epoch = {LANES{demap_newest_state}};
      demap_epoch_state = demap_newest_state;
    end else if (start < LANES) begin
      for (int l = 0; l < LANES; l++)
        frame.epoch[l] = l < start ? demap_epoch_state : demap_newest_state;
      demap_epoch_state = demap_newest_state;
    end else begin
      frame.epoch = {LANES{demap_epoch_state}};
    end
    return frame;
  endfunction

  function automatic int demap_spacing_of(input int spacing);
    return spacing < SPACING_MIN ? SPACING_MIN : spacing > SPACING_MAX ? SPACING_MAX : spacing;
  endfunction

  // Lanes by the copy each one selects
  function automatic void demap_account_lanes(input logic [SEQ_W-1:0] seq, input int index0,
                                              input frame_tag_t frame);
    for (int l = 0; l < LANES; l++) begin
      int index;
      frame_cfg_t cfg;
      bit is_known;
      index = (index0 + l) % FRAME_LEN;
      cfg = demap_copy_cfg[frame.epoch[l]];
      demap_symbols_in++;
      is_known = index < HEADER_LEN ||
          ((index - HEADER_LEN) % demap_spacing_of(int'(cfg.spacing))) == 0;
      if (is_known) begin
        demap_known_in++;
      end else begin
        demap_payload_t item;
        demap_payload_in++;
        for (int p = 0; p < 2; p++) begin
          item.re[p] = fdb_gen_tx(int'(seq), p, l, 0);
          item.im[p] = fdb_gen_tx(int'(seq), p, l, 1);
        end
        item.format = int'(cfg.format);
        demap_payload_queue.push_back(item);
      end
    end
  endfunction

  task automatic demap_drive_cycle(input bit send_block, input bit commit,
                                   input frame_cfg_t next_cfg);
    bit [UNITS_BLOCK_W-1:0] block_bits;
    bit [DEMAP_LLR_BLOCK_W-1:0] out_llr;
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
        demap_cfg = next_cfg;
        fdb_gen_frame(int'(next_cfg.format), int'(next_cfg.spacing));
        // Unlocked, the marked block itself switches
        if (!demap_lock_now) fdb_gen_index(fdb_gen_current_index());
      end
      index0 = fdb_gen_block(block_bits, int'(demap_next_seq));
      tag.seq = demap_next_seq;
      tag.commit = commit;
      tag.drop = demap_drop_next;
      demap_drop_next = 1'b0;
      frame = demap_make_frame(demap_lock_now, demap_lock_now ? index0 : int'(demap_unlocked_index),
                               commit);
      demap_unlocked_index = demap_unlocked_index + INDEX_W'(LANES);
      if (commit) demap_copy_cfg[frame.cfg_epoch] = next_cfg;
      if (demap_lock_now) demap_account_lanes(demap_next_seq, index0, frame);
      if (fdb_dm_block(
              block_bits,
              int'(tag),
              frame,
              demap_cfg,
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
        demap_word_t item;
        item.llr = llr_block_t'(out_llr);
        item.mask = out_mask;
        item.frame_start = frame_start[0];
        item.start_lane = LANE_W'(start_lane);
        item.damaged = damaged[0];
        item.due = cycle + longint'(DEMAP_LATENCY_WORD);
        demap_word_queue.push_back(item);
      end
      demap_model_payload += longint'(payload);
      demap_model_known += longint'(pilots) + longint'(headers);
      if (commit_done != 0) demap_done_queue.push_back(cycle + longint'(DEMAP_LATENCY_DONE));
      demap_in_valid <= 1'b1;
      demap_in_block <= symbol_block_t'(block_bits);
      demap_in_tag <= tag;
      demap_in_frame <= frame;
      demap_next_seq <= demap_next_seq + 1'b1;
    end else begin
      demap_in_valid <= 1'b0;
      demap_in_block <= symbol_block_t'(UNITS_BLOCK_W'({(UNITS_BLOCK_W / 32 + 1) {$urandom}}));
      demap_in_tag   <= block_tag_t'($urandom);
      demap_in_frame <= frame_tag_t'(DEMAP_FRAME_TAG_W'({(DEMAP_FRAME_TAG_W / 32 + 1) {$urandom}}));
    end
  endtask

  // Hard decisions of a 64QAM symbol against the label of its transmitted levels.
  // Every level lies u away from the decision thresholds of all three bits, far
  // above the test noise, so a wrong or zero field is an error.
  function automatic void demap_check_64qam(input llr_symbol_t llr, input int re, input int im,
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
  function automatic void demap_identity_check(input llr_symbol_t llr, input int re, input int im,
                                               input int format, input int pol);
    int coordinate[2];
    coordinate[0] = re;
    coordinate[1] = im;
    if (format == int'(FMT_64QAM)) begin
      demap_check_64qam(llr, re, im, pol);
    end else if (format == int'(FMT_16QAM)) begin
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
    demap_identity_checks++;
  endfunction

  task automatic demap_check_outputs();
    bit done_expected;
    dm_status_t status;
    status = dut.u_demapper.dm_ctrl_status;
    done_expected = demap_done_queue.size() > 0 && demap_done_queue[0] == cycle;
    if (done_expected) void'(demap_done_queue.pop_front());
    check(status.commit_done == done_expected, $sformatf(
          "commit_done %0d, expected %0d", status.commit_done, done_expected));
    if (done_expected) demap_commit_dones++;
    if (demap_done_queue.size() > 0 && demap_done_queue[0] < cycle) begin
      check(0, "commit_done schedule lost");
      void'(demap_done_queue.pop_front());
    end
    if (dut.u_demapper.dm_fec_valid) begin
      if (demap_word_queue.size() == 0) begin
        check(0, "DM output word with none expected");
      end else begin
        demap_word_t item;
        demap_word_t seen;
        bit llr_ok;
        item = demap_word_queue.pop_front();
        seen.llr = dut.u_demapper.dm_fec_llr;
        seen.mask = dut.u_demapper.dm_fec_lane_mask;
        seen.frame_start = dut.u_demapper.dm_fec_frame_start;
        seen.start_lane = dut.u_demapper.dm_fec_start_lane;
        seen.damaged = dut.u_demapper.dm_fec_damaged;
        llr_ok = 1'b1;
        for (int l = 0; l < LANES; l++) begin
          if (item.mask[l]) begin
            if (seen.llr.x[l] != item.llr.x[l] || seen.llr.y[l] != item.llr.y[l]) llr_ok = 0;
          end
        end
        check(llr_ok, "LLRs differ");
        check(seen.mask == item.mask, $sformatf("lane mask %h expected %h", seen.mask, item.mask));
        check(seen.frame_start == item.frame_start && (!item.frame_start ||
              seen.start_lane == item.start_lane), $sformatf(
              "frame start %0d lane %0d, expected %0d lane %0d",
              seen.frame_start,
              seen.start_lane,
              item.frame_start,
              item.start_lane
              ));
        check(seen.damaged == item.damaged, $sformatf(
              "damaged %0d expected %0d", seen.damaged, item.damaged));
        check(status.frame_out == item.frame_start, "frame_out not with the frame start");
        check(cycle == item.due, $sformatf("word left at cycle %0d, expected %0d", cycle, item.due
              ));
        if (item.mask != '1) demap_flush_words++;
        if (item.damaged) demap_damaged_words++;
        if (item.frame_start) demap_frame_starts++;
        demap_words_checked++;
        demap_port_queue.push_back(seen);
        // Accounting and identity, on what the unit sent
        for (int l = 0; l < LANES; l++) begin
          if (seen.mask[l]) begin
            demap_payload_out++;
            if (demap_payload_queue.size() == 0) begin
              check(0, "more payload symbols out than in");
            end else begin
              demap_payload_t symbol;
              symbol = demap_payload_queue.pop_front();
              demap_identity_check(seen.llr.x[l], symbol.re[0], symbol.im[0], symbol.format, 0);
              demap_identity_check(seen.llr.y[l], symbol.re[1], symbol.im[1], symbol.format, 1);
            end
          end
        end
      end
    end else begin
      check(status.frame_out == 1'b0, "frame_out without a word");
    end
    if (demap_word_queue.size() > 0 && cycle > demap_word_queue[0].due) begin
      check(0, "an expected word never left");
      void'(demap_word_queue.pop_front());
    end
  endtask

  // Every demapper word reaches the FEC port unchanged and in order
  function automatic void demap_check_port();
    demap_word_t item;
    if (rst_n !== 1'b1 || fec_valid !== 1'b1) return;
    if (demap_port_queue.size() == 0) begin
      check(1'b0, "FEC word the demapper never sent");
      return;
    end
    item = demap_port_queue.pop_front();
    check(fec_lane_mask == item.mask && fec_frame_start == item.frame_start &&
              fec_damaged == item.damaged && (!item.frame_start ||
              fec_start_lane == item.start_lane), "FEC port sideband differs from the demapper");
    for (int l = 0; l < LANES; l++) begin
      if (item.mask[l] && (fec_llr.x[l] != item.llr.x[l] || fec_llr.y[l] != item.llr.y[l]))
        check(1'b0, $sformatf("FEC port LLRs differ from the demapper on lane %0d", l));
    end
    demap_port_words++;
  endfunction

  // Symbols in equal header plus pilots plus payload out, once the buffer is flushed
  function automatic void demap_accounting(input string where);
    check(demap_payload_queue.size() == 0 && demap_payload_out == demap_payload_in &&
              demap_known_in + demap_payload_out == demap_symbols_in &&
              demap_model_payload == demap_payload_in && demap_model_known == demap_known_in,
          $sformatf(
          "%s: %0d symbols in, %0d known, %0d payload in, %0d out, %0d left, model %0d and %0d",
          where,
          demap_symbols_in,
          demap_known_in,
          demap_payload_in,
          demap_payload_out,
          demap_payload_queue.size(),
          demap_model_payload,
          demap_model_known
          ));
    $display("demapper: %s %0d symbols, %0d header and pilots, %0d payload", where,
             demap_symbols_in, demap_known_in, demap_payload_out);
    demap_symbols_in = 0;
    demap_known_in = 0;
    demap_payload_in = 0;
    demap_payload_out = 0;
    demap_model_payload = 0;
    demap_model_known = 0;
  endfunction

  // Slice reset from the pin, held until the unit's synchronized reset releases
  task automatic demap_reset(input int cycles);
    demap_running = 1'b0;
    demap_in_valid <= 1'b0;
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      check(dut.u_demapper.dm_fec_valid !== 1'b1 && dut.u_demapper.dm_ctrl_status == '0,
            "DM output during reset");
    end
    demap_word_queue.delete();
    demap_port_queue.delete();
    demap_done_queue.delete();
    demap_payload_queue.delete();
    demap_symbols_in = 0;
    demap_known_in = 0;
    demap_payload_in = 0;
    demap_payload_out = 0;
    demap_model_payload = 0;
    demap_model_known = 0;
    demap_next_seq <= '0;
    demap_drop_next = 1'b0;
    demap_epoch_state = 1'b0;
    demap_newest_state = 1'b0;
    demap_copy_cfg[0] = demap_cfg;
    demap_copy_cfg[1] = demap_cfg;
    fdb_dm_reset(demap_cfg);
    // Both copies now hold the active configuration, so the stream takes it at once
    fdb_gen_frame(int'(demap_cfg.format), int'(demap_cfg.spacing));
    fdb_gen_index(fdb_gen_current_index());
    rst_n = 1'b1;
    while (dut.u_demapper.rst_n !== 1'b1) begin
      @(negedge clk);
      check(dut.u_demapper.dm_fec_valid !== 1'b1, "DM output during reset");
    end
    demap_running = 1'b1;
  endtask

  // One cycle of the unit's traffic per clock while the test runs, so the per-cycle code is
  // generated once rather than at every call below
  always @(negedge clk) begin
    if (demap_running) begin
      demap_check_outputs();
      demap_check_port();
      if (demap_commit_next) begin
        demap_drive_cycle(1'b1, 1'b1, demap_next_cfg);
        demap_commit_next = 1'b0;
      end else if (demap_left > 0 && $urandom_range(0, 99) >= demap_idle_percent) begin
        demap_drive_cycle(1'b1, 1'b0, demap_cfg);
        demap_left--;
      end else begin
        demap_drive_cycle(1'b0, 1'b0, demap_cfg);
      end
    end
  end

  task automatic demap_run_blocks(input int count);
    demap_left = count;
    wait (demap_left == 0);
  endtask

  task automatic demap_commit_block(input frame_cfg_t next_cfg);
    demap_next_cfg = next_cfg;
    demap_commit_next = 1'b1;
    wait (!demap_commit_next);
  endtask

  task automatic demap_drain();
    repeat (DEMAP_LATENCY_WORD + 4) @(negedge clk);
  endtask

  // From just before a frame start to just before the next, locked
  task automatic demap_locked_frame(input frame_cfg_t cfg, input int lead_blocks);
    demap_lock_now = 1'b0;
    demap_run_blocks(2);
    demap_commit_block(cfg);
    fdb_gen_index((FRAME_LEN - lead_blocks * LANES - $urandom_range(0, LANES - 1)) % FRAME_LEN);
    demap_lock_now = 1'b1;
    demap_run_blocks(FRAME_LEN / LANES);
    demap_lock_now = 1'b0;
    demap_run_blocks(2);
    demap_drain();
  endtask

  // QPSK and 16QAM LLRs, accounting for S = 16, 32, 100 and 128, format and spacing commits while
  // locked, drops and damaged marks, flush on unlock, commit_done timing, reset with words held
  task automatic test_demapper();
    int spacings[$];
    frame_cfg_t cfg;
    demap_idle_percent = 20;
    demap_lock_now = 1'b0;
    demap_drop_next = 1'b0;
    demap_epoch_state = 1'b0;
    demap_newest_state = 1'b0;
    demap_unlocked_index = '0;
    demap_words_checked = 0;
    demap_port_words = 0;
    demap_flush_words = 0;
    demap_damaged_words = 0;
    demap_frame_starts = 0;
    demap_commit_dones = 0;
    demap_identity_checks = 0;
    demap_drops_sent = 0;
    watchdog_limit = cycle + 64'd16 * FRAME_LEN / 64'(LANES) + 64'd20000;
    check(fdb_init(LANES) == 0, "block model accepts the build size");
    fdb_gen_init(LANES, seed);
    fdb_gen_channel(0, 20.0, 1.0, 0, 0, 0);
    fdb_gen_phase(0.0, 0.0, 0.0);

    demap_cfg = demap_make_cfg(int'(FMT_QPSK), 16);
    fdb_gen_frame(int'(FMT_QPSK), 16);
    demap_in_valid = 1'b0;
    demap_in_block = '0;
    demap_in_tag = '0;
    demap_in_frame = '0;
    demap_next_seq = '0;
    force dut.u_demapper.cpr_dm_valid = demap_in_valid;
    force dut.u_demapper.cpr_dm_block = demap_in_block;
    force dut.u_demapper.cpr_dm_tag = demap_in_tag;
    force dut.u_demapper.cpr_dm_frame = demap_in_frame;
    force dut.u_demapper.ctrl_dm_frame_cfg = demap_cfg;
    // The injected commit markers finish commits that control never started,
    // so control is kept from seeing them. The demapper's own flag is checked above.
    force dut.u_ctrl.dm_commit_done_q = 1'b0;
    demap_reset(2);

    // One whole frame at each spacing, QPSK and 16QAM, accounting over each
    spacings = '{16, 32, 100, 128};
    foreach (spacings[i]) begin
      cfg = demap_make_cfg(i % 2 == 0 ? int'(FMT_QPSK) : int'(FMT_16QAM), spacings[i]);
      demap_idle_percent = $urandom_range(0, 50);
      demap_locked_frame(cfg, $urandom_range(1, 4));
      demap_accounting($sformatf("S = %0d", spacings[i]));
    end

    // One whole 64QAM frame
    cfg = demap_make_cfg(int'(FMT_64QAM), 48);
    demap_idle_percent = $urandom_range(0, 50);
    demap_locked_frame(cfg, $urandom_range(1, 4));
    demap_accounting("64QAM frame");

    // Format and spacing change by a commit while locked, landing on the frame start
    cfg = demap_make_cfg(int'(FMT_16QAM), 48);
    demap_lock_now = 1'b0;
    demap_run_blocks(2);
    demap_commit_block(cfg);
    fdb_gen_index((FRAME_LEN - 40 * LANES - 3) % FRAME_LEN);
    demap_lock_now = 1'b1;
    demap_run_blocks(20);
    demap_commit_block(demap_make_cfg(int'(FMT_64QAM), 16));
    demap_run_blocks(40);
    demap_commit_block(demap_make_cfg(3, 128));
    demap_run_blocks(FRAME_LEN / LANES / 4);
    demap_lock_now = 1'b0;
    demap_run_blocks(2);
    demap_drain();
    demap_accounting("commits while locked");

    // Drops mark the rest of their frame, the next frame is clean
    cfg = demap_make_cfg(int'(FMT_16QAM), 64);
    demap_lock_now = 1'b0;
    demap_run_blocks(2);
    demap_commit_block(cfg);
    fdb_gen_index((FRAME_LEN - 300 * LANES) % FRAME_LEN);
    demap_lock_now = 1'b1;
    demap_run_blocks(100);
    for (int k = 0; k < 2; k++) begin
      fdb_gen_skip();
      demap_drop_next = 1'b1;
      demap_drops_sent++;
      demap_run_blocks(60);
    end
    // A drop of the last block of the frame, so the next block starts the frame
    while (fdb_gen_current_index() != FRAME_LEN - LANES) demap_run_blocks(1);
    fdb_gen_skip();
    demap_drop_next = 1'b1;
    demap_drops_sent++;
    demap_run_blocks(FRAME_LEN / LANES / 8);
    fdb_gen_skip();
    demap_drop_next = 1'b1;
    demap_drops_sent++;
    demap_run_blocks(FRAME_LEN / LANES / 8);
    demap_lock_now = 1'b0;
    demap_run_blocks(2);
    demap_drain();
    check(demap_damaged_words > 0, "no damaged word after drops");
    demap_accounting("drops");

    // Reset in mid-traffic, with words in the buffer and a commit pending
    cfg = demap_make_cfg(int'(FMT_QPSK), 24);
    demap_commit_block(cfg);
    fdb_gen_index($urandom_range(0, FRAME_LEN - 1));
    demap_lock_now = 1'b1;
    demap_run_blocks(50);
    demap_commit_block(demap_make_cfg(int'(FMT_16QAM), 24));
    demap_run_blocks(3);
    demap_reset($urandom_range(1, 5));
    demap_lock_now = 1'b1;
    demap_idle_percent = 70;
    demap_run_blocks(200);
    demap_lock_now = 1'b0;
    demap_run_blocks(2);
    demap_drain();
    demap_accounting("after a reset");
    demap_running = 1'b0;
    apb_idle(4);

    release dut.u_demapper.cpr_dm_valid;
    release dut.u_demapper.cpr_dm_block;
    release dut.u_demapper.cpr_dm_tag;
    release dut.u_demapper.cpr_dm_frame;
    release dut.u_demapper.ctrl_dm_frame_cfg;
    release dut.u_ctrl.dm_commit_done_q;
    check(demap_port_queue.size() == 0, $sformatf(
          "%0d demapper words never reached the FEC port", demap_port_queue.size()));
    check(demap_flush_words > 3, $sformatf("only %0d flush words", demap_flush_words));
    check(demap_frame_starts >= 4, $sformatf("only %0d frame start words", demap_frame_starts));
    check(demap_commit_dones > 6, $sformatf("only %0d commit_done pulses", demap_commit_dones));
    check(fdb_model_errors() == 0, $sformatf("block model reported %0d errors",
                                             fdb_model_errors()));
    $display("demapper: %0d words (%0d at the FEC port), %0d flushes, %0d damaged, %0d frame starts, %0d commits done, %0d symbols decided",
             demap_words_checked, demap_port_words, demap_flush_words, demap_damaged_words,
             demap_frame_starts, demap_commit_dones, demap_identity_checks);
  endtask
