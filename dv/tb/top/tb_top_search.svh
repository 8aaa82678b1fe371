// Frequency search through the whole slice, included in tb_top after the end-to-end tests,
// whose channel imports it uses

  import "DPI-C" function int fd_top_dpi_search_blocks();
  import "DPI-C" function int fd_top_dpi_search_starts();
  import "DPI-C" function int fd_top_dpi_search_landings();
  import "DPI-C" function int fd_top_dpi_search_result();
  import "DPI-C" function int fd_top_dpi_search_coarse_word();
  import "DPI-C" function int fd_top_dpi_foe_freq();
  import "DPI-C" function void fd_top_dpi_freq_hold(input int on);
  import "DPI-C" function void fd_top_dpi_freq_inject(input int seq, input int error);

  localparam logic [11:0] REG_SEARCH_FOE_FREQ_BASE = 12'h200;
  localparam logic [11:0] REG_SEARCH_FOE_CONTROL = 12'h204;
  localparam logic [11:0] REG_SEARCH_FOE_FINE = 12'h20C;
  localparam logic [11:0] REG_SEARCH_FOE_COMMAND = 12'h210;
  localparam logic [11:0] REG_SEARCH_FOE_FREQ = 12'h31C;
  localparam int IRQ_FOE_SEARCH_DONE = 9;
  localparam int ST_SEARCH_BUSY = 6;
  import "DPI-C" function int fd_top_dpi_search_presented();
  import "DPI-C" function void fd_top_dpi_search_copy();
  import "DPI-C" function int fd_top_dpi_search_pending_loads();
  import "DPI-C" function int fd_top_dpi_search_landed();
  import "DPI-C" function int fd_top_dpi_shadow(input int offset);

  // Two coarse trials or a quarter of a fine trial per pass
  localparam int SEARCH_PASSES = (179 + 1) / 2 + 11 * 32 / 8;
  localparam int SEARCH_BLOCKS = 128 / LANES + SEARCH_PASSES * 512 / LANES + 64;
  localparam int FOE_LATENCY = 9;
  localparam longint SEARCH_FINE_STEP = 64'h6E978;

  // Output-side view of a search, from the ports alone
  bit search_armed;
  bit search_counting;
  int search_count;
  int search_done_pulses;
  int search_done_count;
  logic [31:0] search_done_freq;
  logic [SEQ_W-1:0] search_input_seq;
  int edge_watch;
  longint edge_wrong_sign;

  always @(negedge clk) begin
    if (rst_n === 1'b1 && dut.eq_foe_valid === 1'b1) search_input_seq = dut.eq_foe_tag.seq;
    if (rst_n === 1'b1 && dut.foe_fs_valid === 1'b1 && edge_watch != 0) begin
      if (dut.foe_fs_nco.freq[NCO_W-1] !== (edge_watch < 0)) edge_wrong_sign++;
    end
    if (rst_n === 1'b1 && dut.foe_fs_valid === 1'b1) begin
      if (search_counting) begin
        search_count++;
      end else if (search_armed && dut.foe_fs_tag.commit === 1'b1) begin
        search_armed = 1'b0;
        search_counting = 1'b1;
        search_count = 0;
      end
      if (dut.foe_ctrl_status.search_done === 1'b1) begin
        search_done_pulses++;
        search_done_count = search_counting ? search_count : -1;
        search_done_freq = dut.foe_fs_nco.freq;
        search_counting = 1'b0;
      end
    end else if (rst_n === 1'b1 && dut.foe_ctrl_status.search_done !== 1'b0) begin
      check(1'b0, "search_done only with a valid output block");
    end
  end

  // Control copies a result into FOE_FREQ_BASE in the cycle after the landing block leaves the
  // estimator. The model makes that copy after the APB accesses of the cycle have reached it, so
  // the result wins over a write or a commit copy in the same cycle.
  longint search_copy_cycle = -1;

  always @(negedge clk) begin
    #1ps;
    if (rst_n !== 1'b1) begin
      search_copy_cycle = -1;
    end else if (model_on) begin
      if (search_copy_cycle >= 0 && cycle == search_copy_cycle + 1) begin
        fd_top_dpi_search_copy();
        search_copy_cycle = -1;
      end
      if (fd_top_dpi_search_presented() != 0) search_copy_cycle = cycle + 1;
    end
  end

  // Running flag against the estimator's input blocks: high from the cycle after block 0 enters up
  // to and including the cycle in which the landing block enters
  bit busy_armed;
  bit busy_expected;
  int busy_count;
  longint busy_errors;
  longint busy_cycles;

  always @(negedge clk) begin
    if (rst_n === 1'b1 && model_on) begin
      if (dut.foe_ctrl_search_busy !== busy_expected) busy_errors++;
      if (busy_expected) busy_cycles++;
      if (dut.eq_foe_valid === 1'b1) begin
        if (busy_expected) begin
          busy_count++;
          if (busy_count == SEARCH_BLOCKS) busy_expected = 1'b0;
        end
        if (busy_armed && dut.eq_foe_tag.commit === 1'b1) begin
          busy_armed = 1'b0;
          busy_expected = 1'b1;
          busy_count = 0;
        end
      end
    end
  end

  // Commit that the model sees, then the one-shot cleared once the marker has passed
  task automatic search_commit();
    longint go_cycle;
    bit reached;
    commit_when_idle(go_cycle);
    wait_status_bit(ST_BUSY, 1'b0, 4000, reached);
    check(reached, "commit completes");
    fd_top_dpi_commit_done();
  endtask

  // Tracking pushes the word toward one edge with the largest error on every new block.
  // The feedback is driven in place of carrier recovery's, from the first call to the end of
  // the test, and handed to the model a cycle before it reaches the estimator. Its seq is the
  // estimator's latest input, which the model has passed already but whose target it has not.
  bit edge_forced;

  task automatic search_edge(input int direction);
    int error;
    logic [SEQ_W-1:0] last_seq;
    logic [31:0] data;
    logic [31:0] edge_word;
    freq_fb_t feedback;

    error = direction > 0 ? 32'sh007F_FFFF : -32'sh0080_0000;
    edge_word = direction > 0 ? 32'h7FFF_FFFF : 32'h8000_0000;
    apb_write(REG_SEARCH_FOE_FREQ_BASE, direction > 0 ? 32'h7FFF_0000 : 32'h8001_0000);
    apb_write(REG_SEARCH_FOE_CONTROL, 32'h0000_0001);
    search_commit();
    edge_wrong_sign = 0;
    edge_watch = direction;

    if (!edge_forced) begin
      @(negedge clk);
      #2ps;
      force dut.cpr_foe_freq = '0;
      fd_top_dpi_freq_hold(1);
      edge_forced = 1'b1;
    end
    last_seq = search_input_seq;
    for (int injected = 0; injected < 300;) begin
      @(negedge clk);
      #2ps;
      force dut.cpr_foe_freq = '0;
      if (search_input_seq != last_seq) begin
        last_seq = search_input_seq;
        fd_top_dpi_freq_inject(int'(last_seq), error);
        feedback.valid = 1'b1;
        feedback.seq = last_seq;
        feedback.error = 24'(error);
        force dut.cpr_foe_freq = feedback;
        injected++;
      end
    end
    @(negedge clk);
    #2ps;
    force dut.cpr_foe_freq = '0;
    apb_idle(2 * DELAY_FREQ + 64);
    edge_watch = 0;

    apb_read(REG_SEARCH_FOE_FREQ, data);
    check(data == edge_word, $sformatf("FOE_FREQ 0x%08x held at the edge 0x%08x", data, edge_word));
    check(fd_top_dpi_foe_freq() == int'(edge_word), "model word at the edge");
    check(edge_wrong_sign == 0, $sformatf(
          "frequency word never wraps past the edge, %0d blocks of the other sign",
          edge_wrong_sign));

    apb_write(REG_SEARCH_FOE_FREQ_BASE, 32'h0);
    apb_write(REG_SEARCH_FOE_CONTROL, 32'h0000_0800);
    search_commit();
  endtask

  // One search at a channel offset in turns per symbol
  task automatic search_one(input real offset, input bit restart);
    longint injected;
    longint seen;
    int pulses;
    int landings;
    bit raised;
    bit busy;
    logic [31:0] base;
    logic [31:0] data;

    injected = longint'(offset * 4294967296.0);
    fd_channel_set_freq_offset(offset);
    apb_idle(4 * FRAME_LEN / LANES);
    apb_write(REG_IRQ_STATUS, 32'(1 << IRQ_FOE_SEARCH_DONE));
    pulses = search_done_pulses;
    search_done_count = -1;
    landings = fd_top_dpi_search_landings();
    apb_read(REG_SEARCH_FOE_FREQ_BASE, base);

    // With restart set, a first search with a short fine step, which the second start abandons
    if (restart) apb_write(REG_SEARCH_FOE_FINE, 32'h0001_0000);
    apb_write(REG_SEARCH_FOE_COMMAND, 32'h1);
    search_armed = 1'b1;
    busy_armed = 1'b1;
    search_commit();
    apb_read(REG_STATUS, data);
    check(data[ST_SEARCH_BUSY], "STATUS.SEARCH_BUSY while the search runs");

    // A second start while the first runs starts afresh with its own steps, and the blocks are
    // counted from its block 0
    if (restart) begin
      apb_write(REG_SEARCH_FOE_FINE, 32'(SEARCH_FINE_STEP));
      apb_write(REG_SEARCH_FOE_COMMAND, 32'h1);
      search_counting = 1'b0;
      search_armed = 1'b1;
      busy_armed = 1'b1;
      search_commit();
    end

    // FOE_FREQ_BASE keeps its value while the search runs and holds the result once busy clears.
    // The copy and the fall of busy share one edge, so the base is read first and only judged
    // when the status read after it still shows busy.
    busy = 1'b1;
    for (int i = 0; i < 4 * SEARCH_BLOCKS / 8 && busy; i++) begin
      logic [31:0] base_now;
      apb_idle(8);
      apb_read(REG_SEARCH_FOE_FREQ_BASE, base_now);
      apb_read(REG_STATUS, data);
      busy = data[ST_SEARCH_BUSY];
      if (busy && base_now != base) begin
        check(1'b0, $sformatf("FOE_FREQ_BASE 0x%08x changed during the search", base_now));
        base = base_now;
      end
    end
    check(!busy, "STATUS.SEARCH_BUSY clears");
    apb_read(REG_SEARCH_FOE_FREQ_BASE, base);
    check(base == 32'(fd_top_dpi_search_result()), $sformatf(
          "FOE_FREQ_BASE 0x%08x holds the result once SEARCH_BUSY clears", base));
    check(fd_top_dpi_active(32'h200) == fd_top_dpi_search_result(),
          "model active FOE_FREQ_BASE holds the result");
    raised = 1'b0;
    for (int i = 0; i < 64 && !raised; i++) begin
      apb_idle(1);
      raised = irq === 1'b1;
    end
    apb_idle(16);

    check(raised, $sformatf("irq on FOE_SEARCH_DONE at offset %0d", injected));
    apb_read(REG_IRQ_STATUS, data);
    check(data[IRQ_FOE_SEARCH_DONE], "IRQ_STATUS.FOE_SEARCH_DONE set");
    check(search_done_pulses == pulses + 1, $sformatf(
          "one search_done pulse, %0d seen", search_done_pulses - pulses));
    check(search_done_count == SEARCH_BLOCKS, $sformatf(
          "result lands on search block %0d, expected %0d", search_done_count, SEARCH_BLOCKS));
    check(fd_top_dpi_search_landings() == landings + 1, "model lands one search");

    // Readback against the model and the injected offset
    apb_read(REG_SEARCH_FOE_FREQ, data);
    seen = longint'(signed'(data));
    $display("search: offset %0d coarse %0d result %0d readback %0d landing word %0d", injected,
             fd_top_dpi_search_coarse_word(), fd_top_dpi_search_result(), seen,
             signed'(search_done_freq));
    check(data == 32'(fd_top_dpi_search_result()), "FOE_FREQ holds the model result");
    check(search_done_freq == 32'(fd_top_dpi_search_result()),
          "landing block word equals the model result");
    check(seen - injected <= SEARCH_FINE_STEP && injected - seen <= SEARCH_FINE_STEP, $sformatf(
          "FOE_FREQ %0d within a fine step of the injected %0d", seen, injected));
    apb_write(REG_IRQ_STATUS, 32'(1 << IRQ_FOE_SEARCH_DONE));
  endtask

  task automatic search_test();
    real offsets[4] = '{0.0004, 0.0925, -0.0925, -0.0313};
    int format;
    int count;
    logic [31:0] data;
    model_on = 1'b1;
    fd_channel_defaults();
    fd_channel_set_snr_db(30.0);
    // The frame's format sets the search grid, and +search_count runs the first offsets only
    format = 0;
    count = $size(offsets);
    void'($value$plusargs("search_format=%d", format));
    void'($value$plusargs("search_count=%d", count));
    fd_channel_set_format(format);
    check(fd_channel_init(LANES, seed) == 0, "channel generator accepts the build size");
    adc_stimulus = STIM_CHANNEL;
    watchdog_limit = cycle + 12 * longint'(SEARCH_BLOCKS) + 64 * FRAME_LEN / LANES;
    check(fd_top_dpi_search_blocks() == SEARCH_BLOCKS, "model and testbench agree on SEARCH_BLOCKS");

    // Tracking off, so the frequency word is exactly the base that the search sets
    apb_write(REG_IRQ_ENABLE, 32'(1 << IRQ_FOE_SEARCH_DONE));
    apb_write(REG_SEARCH_FOE_CONTROL, 32'h0000_0800);
    apb_write(12'h244, 32'h0000_2000 | 32'(format));
    start_traffic();
    apb_idle(FRAME_LEN / LANES);
    search_commit();

    for (int i = 0; i < count; i++) search_one(offsets[i], i == 0);
    check(fd_top_dpi_search_starts() == count + 1, $sformatf(
          "model started %0d searches", fd_top_dpi_search_starts()));
    check(busy_errors == 0 && busy_cycles > 0, $sformatf(
          "foe_ctrl_search_busy follows the search blocks, %0d of %0d cycles differ", busy_errors,
          busy_cycles));

    // A commit after the search keeps the result, because control copied it into FOE_FREQ_BASE
    search_commit();
    apb_idle(64);
    apb_read(REG_SEARCH_FOE_FREQ, data);
    check(data == 32'(fd_top_dpi_search_result()), $sformatf(
          "a commit after the search keeps the result, FOE_FREQ 0x%08x", data));

    // Without a start nothing changes, and a commit restores the written base
    apb_write(REG_SEARCH_FOE_FREQ_BASE, 32'h0000_1000);
    search_commit();
    apb_idle(64);
    apb_read(REG_SEARCH_FOE_FREQ, data);
    check(data == 32'h0000_1000, $sformatf("a commit reloads FOE_FREQ_BASE, FOE_FREQ 0x%08x", data));
    check(fd_top_dpi_foe_freq() == 32'h0000_1000, "model word after the commit");

    search_edge(1);
    search_edge(-1);
    adc_run = 1'b0;
    apb_idle(400);
  endtask

  // Commits that meet a landing ---------------------------------------------------------------
  // Traffic without idle cycles, so a block enters the estimator in every cycle and the landing
  // block enters SEARCH_BLOCKS cycles after block 0. A commit's marked block is placed on a chosen
  // cycle from the delay between the COMMIT.GO call and its marked block at the estimator, which a
  // probe commit measures first. Each case writes a base of its own before the commit, so a lost
  // result would show as that base in the word.

  longint meet_marker_cycle;
  longint meet_done_cycle;
  int meet_markers;

  always @(negedge clk) begin
    if (rst_n === 1'b1 && dut.eq_foe_valid === 1'b1 && dut.eq_foe_tag.commit === 1'b1) begin
      meet_marker_cycle = cycle;
      meet_markers++;
    end
    if (rst_n === 1'b1 && dut.foe_ctrl_status.search_done === 1'b1) meet_done_cycle = cycle;
  end

  task automatic meet_wait_until(input longint target);
    check(cycle < target, $sformatf("case scheduled for cycle %0d, already at %0d", target, cycle));
    while (cycle < target) @(negedge clk);
  endtask

  // Commit whose COMMIT.GO call is made at a given cycle
  task automatic meet_commit_at(input longint call_cycle, output longint access_cycle);
    meet_wait_until(call_cycle);
    apb_write(REG_COMMIT, 32'h1);
    access_cycle = apb_last_access_cycle;
    fd_top_dpi_commit_copy(0);
  endtask

  task automatic meet_commit_end();
    bit reached;
    wait_status_bit(ST_BUSY, 1'b0, 4000, reached);
    check(reached, "commit completes");
    fd_top_dpi_commit_done();
  endtask

  // Marked block of a commit that the caller has just started at the estimator input
  task automatic meet_marker_after(input int markers_before, output longint marker_cycle);
    for (int i = 0; i < 100000 && meet_markers == markers_before; i++) @(negedge clk);
    check(meet_markers == markers_before + 1, "marked block reaches the estimator");
    marker_cycle = meet_marker_cycle;
  endtask

  // marker: the marked block's cycle relative to the landing block, write: an FOE_FREQ_BASE
  // write's access cycle relative to control's copy cycle, go: the COMMIT.GO access cycle
  // relative to the copy cycle. A field of 99 leaves that request out. same: the write carries
  // the search result itself instead of a base of its own.
  typedef struct {
    int marker;
    int write;
    int go;
    bit same;
  } meet_case_t;

  task automatic search_meet_test();
    int marker_offsets[6] = '{-1, 0, 1, 2, 10, 11};
    meet_case_t cases[$];
    string only;
    longint probe_call;
    longint call_delay;
    longint access_delay;
    longint block0_cycle;
    longint marker_cycle;
    longint access_cycle;
    longint go_access;
    logic [31:0] data;
    int markers;
    int kept;

    if (!$value$plusargs("meet_only=%s", only)) only = "all";
    if (only == "all" || only == "marker") begin
      foreach (marker_offsets[i]) begin
        meet_case_t entry;
        entry.marker = marker_offsets[i];
        entry.write = i % 3 - 1;
        entry.go = 99;
        entry.same = 1'b0;
        cases.push_back(entry);
      end
    end
    // A write in the copy cycle while the result is pending, of the result and of another value
    if (only == "all" || only == "write") begin
      for (int i = 0; i < 2; i++) begin
        meet_case_t entry;
        entry.marker = 2;
        entry.write = 0;
        entry.go = 99;
        entry.same = i == 0;
        cases.push_back(entry);
      end
    end
    if (only == "all" || only == "copy") begin
      for (int i = -1; i <= 1; i++) begin
        meet_case_t entry;
        entry.marker = 99;
        entry.write = 99;
        entry.go = i;
        entry.same = 1'b0;
        cases.push_back(entry);
      end
    end
    check(cases.size() > 0, $sformatf("meet_only=%s names a set of cases", only));

    model_on = 1'b1;
    apb_idle_percent = 0;
    fd_channel_defaults();
    fd_channel_set_snr_db(30.0);
    fd_channel_set_idle_ppm(0.0);
    fd_channel_set_freq_offset(0.0313);
    check(fd_channel_init(LANES, seed) == 0, "channel generator accepts the build size");
    adc_stimulus = STIM_CHANNEL;
    watchdog_limit = cycle + longint'(cases.size() + 2) * (SEARCH_BLOCKS + 4000) + 8 * FRAME_LEN / LANES;

    apb_write(REG_SEARCH_FOE_CONTROL, 32'h0000_0800);
    start_traffic();
    apb_idle(FRAME_LEN / LANES);
    search_commit();

    // Probe: delay from the COMMIT.GO call to its access phase and to its marked block
    markers = meet_markers;
    probe_call = cycle + 1;
    meet_commit_at(probe_call, access_cycle);
    meet_marker_after(markers, marker_cycle);
    call_delay = marker_cycle - probe_call;
    access_delay = access_cycle - probe_call;
    meet_commit_end();
    $display("search_meet: COMMIT.GO access to marked block at the estimator %0d cycles",
             marker_cycle - access_cycle);

    // First search
    apb_write(REG_SEARCH_FOE_COMMAND, 32'h1);
    markers = meet_markers;
    meet_commit_at(cycle + 1, access_cycle);
    meet_marker_after(markers, block0_cycle);
    meet_commit_end();

    kept = 0;
    foreach (cases[k]) begin
      longint landing;
      longint copy;
      longint marker_seen;
      logic [31:0] base;
      logic [31:0] written;
      logic [31:0] result;
      bit started;

      landing = block0_cycle + SEARCH_BLOCKS;
      copy = landing + FOE_LATENCY + 1;
      base = 32'h0100_0000 * (k + 1);
      written = 32'h0280_0000 + 32'(k);
      apb_write(REG_SEARCH_FOE_FREQ_BASE, base);
      // A start before the landing block would abandon the search, so that commit carries none
      if (cases[k].marker == 99 || cases[k].marker >= 0) apb_write(REG_SEARCH_FOE_COMMAND, 32'h1);

      // The commit, timed by its marked block or by its access phase
      markers = meet_markers;
      if (cases[k].marker != 99) begin
        meet_commit_at(landing + cases[k].marker - call_delay, go_access);
      end
      if (cases[k].write != 99) begin
        meet_wait_until(copy + cases[k].write - access_delay);
        if (cases[k].same) written = 32'(fd_top_dpi_search_landed());
        apb_write(REG_SEARCH_FOE_FREQ_BASE, written);
        check(apb_last_access_cycle == copy + cases[k].write, $sformatf(
              "FOE_FREQ_BASE write in cycle %0d, planned for %0d", apb_last_access_cycle,
              copy + cases[k].write));
      end
      if (cases[k].go != 99) begin
        meet_commit_at(copy + cases[k].go - access_delay, go_access);
        check(go_access == copy + cases[k].go, $sformatf(
              "COMMIT.GO in cycle %0d, planned for %0d", go_access, copy + cases[k].go));
      end
      meet_marker_after(markers, marker_seen);
      meet_commit_end();
      apb_idle(2 * FOE_LATENCY);

      // Where the requests fell, from the slice's own landing
      check(meet_done_cycle == landing + FOE_LATENCY, $sformatf(
            "landing block leaves the estimator in cycle %0d, planned for %0d", meet_done_cycle,
            landing + FOE_LATENCY));
      result = 32'(fd_top_dpi_search_landed());
      $display("search_meet: case %0d marked block at landing %0d, write at copy %0d, GO at copy %0d, result %0d, base %0d",
               k, marker_seen - (meet_done_cycle - FOE_LATENCY),
               cases[k].write == 99 ? 0 : cases[k].write, cases[k].go == 99 ? 0 : cases[k].go,
               signed'(result), signed'(base));
      if (cases[k].write != 99)
        $display("search_meet: case %0d writes %0d, %0s the result", k, signed'(written),
                 written == result ? "equal to" : "other than");
      if (cases[k].same)
        check(written == result, $sformatf("case %0d: the write carries the result %0d", k,
                                           signed'(result)));

      // The result is never lost: the word is the result, with tracking off
      apb_read(REG_SEARCH_FOE_FREQ, data);
      check(data == result, $sformatf("case %0d: FOE_FREQ %0d holds the result %0d", k, signed'(data),
                                      signed'(result)));
      check(fd_top_dpi_foe_freq() == int'(result), $sformatf("case %0d: model word is the result", k));
      check(fd_top_dpi_active(32'h200) == int'(result), $sformatf(
            "case %0d: model active FOE_FREQ_BASE holds the result", k));
      if (data == result) kept++;

      // A write in or before the copy cycle loses to the result, a later one stays in the shadow
      apb_read(REG_SEARCH_FOE_FREQ_BASE, data);
      check(data == 32'(fd_top_dpi_shadow(32'h200)), $sformatf(
            "case %0d: FOE_FREQ_BASE 0x%08x, the model gives 0x%08x", k, data, fd_top_dpi_shadow(32'h200)));
      if (cases[k].write != 99)
        check(data == (cases[k].write <= 0 ? result : written), $sformatf(
              "case %0d: FOE_FREQ_BASE 0x%08x after a write at copy %0d", k, data, cases[k].write));
      else
        check(data == result, $sformatf("case %0d: FOE_FREQ_BASE 0x%08x holds the result", k, data));

      // The next search starts from this case's commit unless that commit carried no start
      started = cases[k].marker == 99 || cases[k].marker >= 0;
      if (started) begin
        block0_cycle = marker_seen;
      end else begin
        apb_write(REG_SEARCH_FOE_COMMAND, 32'h1);
        markers = meet_markers;
        meet_commit_at(cycle + 1, access_cycle);
        meet_marker_after(markers, block0_cycle);
        meet_commit_end();
      end
    end
    check(kept == cases.size(), $sformatf("result kept in %0d of %0d cases", kept, cases.size()));
    $display("search_meet: %0d cases, %0d marked blocks took the pending result in the model", cases.size(),
             fd_top_dpi_search_pending_loads());
    adc_run = 1'b0;
    apb_idle(400);
  endtask

  task automatic search_run(input string name, output bit known);
    known = 1'b1;
    case (name)
      "search": search_test();
      "search_meet": search_meet_test();
      default: known = 1'b0;
    endcase
  endtask
