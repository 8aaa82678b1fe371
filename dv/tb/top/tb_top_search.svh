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
  localparam int SEARCH_BLOCKS = 128 / LANES + (179 * 4 + 11 * 32) * 512 / LANES + 64;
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
        if (busy_armed && !busy_expected && dut.eq_foe_tag.commit === 1'b1) begin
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

    apb_write(REG_SEARCH_FOE_COMMAND, 32'h1);
    search_armed = 1'b1;
    busy_armed = 1'b1;
    search_commit();
    apb_read(REG_STATUS, data);
    check(data[ST_SEARCH_BUSY], "STATUS.SEARCH_BUSY while the search runs");

    // A second start while the first runs is ignored
    if (restart) begin
      apb_write(REG_SEARCH_FOE_FINE, 32'h0001_0000);
      apb_write(REG_SEARCH_FOE_COMMAND, 32'h1);
      search_commit();
      apb_write(REG_SEARCH_FOE_FINE, 32'(SEARCH_FINE_STEP));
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
    logic [31:0] data;
    model_on = 1'b1;
    fd_channel_defaults();
    fd_channel_set_snr_db(30.0);
    check(fd_channel_init(LANES, seed) == 0, "channel generator accepts the build size");
    adc_stimulus = STIM_CHANNEL;
    watchdog_limit = cycle + 12 * longint'(SEARCH_BLOCKS) + 64 * FRAME_LEN / LANES;
    check(fd_top_dpi_search_blocks() == SEARCH_BLOCKS, "model and testbench agree on SEARCH_BLOCKS");

    // Tracking off, so the frequency word is exactly the base that the search sets
    apb_write(REG_IRQ_ENABLE, 32'(1 << IRQ_FOE_SEARCH_DONE));
    apb_write(REG_SEARCH_FOE_CONTROL, 32'h0000_0800);
    start_traffic();
    apb_idle(FRAME_LEN / LANES);
    search_commit();

    foreach (offsets[i]) search_one(offsets[i], i == 0);
    check(fd_top_dpi_search_starts() == $size(offsets), $sformatf(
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

  task automatic search_run(input string name, output bit known);
    known = 1'b1;
    case (name)
      "search": search_test();
      default: known = 1'b0;
    endcase
  endtask
