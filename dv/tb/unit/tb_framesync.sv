// Unit testbench of the frame synchronizer
module tb_framesync;
  import fd_pkg::*;

  localparam int BLOCK_W = $bits(symbol_block_t);
  localparam int FS_CFG_W = $bits(fs_cfg_t);
  localparam int FRAME_CFG_W = $bits(frame_cfg_t);
  localparam int NCO_TAG_W = $bits(nco_tag_t);
  localparam int FRAME_TAG_W = $bits(frame_tag_t);
  localparam int STATUS_W = $bits(fs_status_t);
  localparam int LATENCY = 10;
  localparam int BLOCKS_PER_FRAME = FRAME_LEN / LANES;
  localparam longint WATCHDOG_CYCLES = 64'd60 * BLOCKS_PER_FRAME;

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
  import "DPI-C" function void fdb_gen_y_delay(input int symbols);
  import "DPI-C" function int fdb_gen_block(
    output bit [BLOCK_W-1:0] block,
    input int slot
  );
  import "DPI-C" function void fdb_gen_skip();
  import "DPI-C" function int fdb_gen_tx_index(input int slot);
  import "DPI-C" function void fdb_fs_reset(
    input bit [FS_CFG_W-1:0] fs_cfg,
    input bit [FRAME_CFG_W-1:0] frame_cfg
  );
  import "DPI-C" function int fdb_fs_block(
    input bit [BLOCK_W-1:0] block,
    input int tag,
    input bit [NCO_TAG_W-1:0] nco,
    input bit [FS_CFG_W-1:0] fs_cfg,
    input bit [FRAME_CFG_W-1:0] frame_cfg,
    output bit [BLOCK_W-1:0] out_block,
    output int out_tag,
    output bit [NCO_TAG_W-1:0] out_nco,
    output bit [FRAME_TAG_W-1:0] out_frame,
    output int out_status
  );

  typedef struct {
    bit [BLOCK_W-1:0] block;
    block_tag_t tag;
    bit [NCO_TAG_W-1:0] nco;
    bit [FRAME_TAG_W-1:0] frame;
    bit [STATUS_W-1:0] status;
    longint due;
  } expected_t;

  // Clock, reset and the unit
  logic clk = 1'b0;
  logic rst_n;
  logic foe_fs_valid;
  symbol_block_t foe_fs_block;
  block_tag_t foe_fs_tag;
  nco_tag_t foe_fs_nco;
  fs_cfg_t ctrl_fs_cfg;
  frame_cfg_t ctrl_fs_frame_cfg;
  logic fs_cpr_valid;
  symbol_block_t fs_cpr_block;
  block_tag_t fs_cpr_tag;
  nco_tag_t fs_cpr_nco;
  frame_tag_t fs_cpr_frame;
  fs_status_t fs_ctrl_status;

  always #1 clk = ~clk;

  fd_framesync dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .foe_fs_valid     (foe_fs_valid),
      .foe_fs_block     (foe_fs_block),
      .foe_fs_tag       (foe_fs_tag),
      .foe_fs_nco       (foe_fs_nco),
      .ctrl_fs_cfg      (ctrl_fs_cfg),
      .ctrl_fs_frame_cfg(ctrl_fs_frame_cfg),
      .fs_cpr_valid     (fs_cpr_valid),
      .fs_cpr_block     (fs_cpr_block),
      .fs_cpr_tag       (fs_cpr_tag),
      .fs_cpr_nco       (fs_cpr_nco),
      .fs_cpr_frame     (fs_cpr_frame),
      .fs_ctrl_status   (fs_ctrl_status)
  );

  // Test state
  int passed;
  int failed;
  int reported;
  int report_limit;
  longint cycle;
  int seed;
  int idle_percent;
  int commit_per_mille;
  bit drop_next;
  logic [SEQ_W-1:0] next_seq;
  expected_t expected_queue[$];
  fs_status_t status_hold;
  // what the outputs showed since the last clear
  int locked_blocks;
  int unlocked_blocks;
  int lock_events;
  int unlock_events;
  int swap_reports;
  int straight_reports;
  int index_checks;
  int epoch_flips;
  int blocks_checked;
  int drops_sent;
  int distance_seen[int];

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

  function automatic void clear_seen();
    locked_blocks = 0;
    unlocked_blocks = 0;
    lock_events = 0;
    unlock_events = 0;
    swap_reports = 0;
    straight_reports = 0;
  endfunction

  function automatic fs_cfg_t make_fs_cfg(input int hits, input int misses, input int threshold);
    fs_cfg_t cfg;
    cfg.lock_hits = 4'(hits);
    cfg.unlock_misses = 4'(misses);
    cfg.threshold = 8'(threshold);
    return cfg;
  endfunction

  // Only the seeds matter here, the other fields change to show they are ignored
  function automatic frame_cfg_t make_frame_cfg(input logic [PRBS_W-1:0] seed_x,
                                                input logic [PRBS_W-1:0] seed_y);
    frame_cfg_t cfg;
    cfg = frame_cfg_t'({($bits(frame_cfg_t) / 32 + 1) {$urandom}});
    cfg.seed_x = seed_x;
    cfg.seed_y = seed_y;
    return cfg;
  endfunction

  task automatic drive_cycle(input bit send_block, input bit commit);
    bit [BLOCK_W-1:0] block_bits;
    bit [BLOCK_W-1:0] out_bits;
    bit [NCO_TAG_W-1:0] nco_bits;
    bit [NCO_TAG_W-1:0] out_nco;
    bit [FRAME_TAG_W-1:0] out_frame;
    block_tag_t tag;
    int out_tag;
    int out_status;
    if (send_block) begin
      void'(fdb_gen_block(block_bits, int'(next_seq)));
      nco_bits = NCO_TAG_W'({$urandom, $urandom});
      tag.seq = next_seq;
      tag.commit = commit;
      tag.drop = drop_next;
      drop_next = 1'b0;
      if (commit)
        ctrl_fs_frame_cfg = make_frame_cfg(ctrl_fs_frame_cfg.seed_x, ctrl_fs_frame_cfg.seed_y);
      if (fdb_fs_block(
              block_bits,
              int'(tag),
              nco_bits,
              ctrl_fs_cfg,
              ctrl_fs_frame_cfg,
              out_bits,
              out_tag,
              out_nco,
              out_frame,
              out_status
          ) != 0) begin
        expected_t item;
        item.block = out_bits;
        item.tag = block_tag_t'(out_tag);
        item.nco = out_nco;
        item.frame = out_frame;
        item.status = STATUS_W'(out_status);
        item.due = cycle + longint'(LATENCY);
        expected_queue.push_back(item);
      end
      foe_fs_valid <= 1'b1;
      foe_fs_block <= symbol_block_t'(block_bits);
      foe_fs_tag <= tag;
      foe_fs_nco <= nco_tag_t'(nco_bits);
      next_seq <= next_seq + 1'b1;
    end else begin
      foe_fs_valid <= 1'b0;
      foe_fs_block <= symbol_block_t'(BLOCK_W'({(BLOCK_W / 32 + 1) {$urandom}}));
      foe_fs_tag   <= block_tag_t'($urandom);
      foe_fs_nco   <= nco_tag_t'(NCO_TAG_W'({$urandom, $urandom}));
    end
  endtask

  // Independent checks on what the model and the unit agreed on
  function automatic void observe(input frame_tag_t frame, input block_tag_t tag,
                                  input fs_status_t status);
    if (frame.lock) begin
      int true_index;
      true_index = fdb_gen_tx_index(int'(tag.seq));
      locked_blocks++;
      check(int'(frame.index) == true_index, $sformatf(
            "locked index %0d, the stream is at %0d", frame.index, true_index));
      index_checks++;
    end else begin
      unlocked_blocks++;
    end
    if (status.locked_event) lock_events++;
    if (status.unlocked_event) unlock_events++;
    if (status.header_found && status.swap) swap_reports++;
    if (status.header_found && !status.swap) begin
      straight_reports++;
      distance_seen[int'(status.lane_distance)] = 1;
    end
    if (frame.epoch != {LANES{frame.epoch[0]}}) epoch_flips++;
  endfunction

  task automatic check_outputs();
    fs_status_t expected_status;
    expected_status = status_hold;
    expected_status.locked_event = 1'b0;
    expected_status.unlocked_event = 1'b0;
    expected_status.header_found = 1'b0;
    if (fs_cpr_valid) begin
      if (expected_queue.size() == 0) begin
        check(0, "output block with none expected");
      end else begin
        expected_t item;
        item = expected_queue.pop_front();
        check(fs_cpr_block == symbol_block_t'(item.block), $sformatf(
              "block seq %0d differs", item.tag.seq));
        check(fs_cpr_tag == item.tag, $sformatf("tag %h expected %h", fs_cpr_tag, item.tag));
        check(fs_cpr_nco == nco_tag_t'(item.nco), $sformatf("nco seq %0d differs", item.tag.seq));
        check(fs_cpr_frame == frame_tag_t'(item.frame), $sformatf(
              "frame tag seq %0d: lock %0d index %0d epoch %h cfg_epoch %0d, expected %p",
              item.tag.seq,
              fs_cpr_frame.lock,
              fs_cpr_frame.index,
              fs_cpr_frame.epoch,
              fs_cpr_frame.cfg_epoch,
              frame_tag_t'(item.frame)
              ));
        check(cycle == item.due, $sformatf(
              "seq %0d left at cycle %0d, expected %0d", item.tag.seq, cycle, item.due));
        expected_status = fs_status_t'(item.status);
        status_hold = expected_status;
        observe(frame_tag_t'(item.frame), item.tag, expected_status);
        blocks_checked++;
      end
    end
    if (fs_ctrl_status != expected_status)
      check(0, $sformatf("status %p expected %p", fs_ctrl_status, expected_status));
    if (expected_queue.size() > 0 && cycle > expected_queue[0].due) begin
      check(0, $sformatf("seq %0d never left", expected_queue[0].tag.seq));
      void'(expected_queue.pop_front());
    end
  endtask

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    foe_fs_valid <= 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      check(!fs_cpr_valid, "output valid during reset");
    end
    expected_queue.delete();
    status_hold = '0;
    next_seq <= '0;
    drop_next = 1'b0;
    fdb_fs_reset(ctrl_fs_cfg, ctrl_fs_frame_cfg);
    rst_n <= 1'b1;
  endtask

  task automatic run_blocks(input int count);
    int sent;
    sent = 0;
    while (sent < count) begin
      @(negedge clk);
      check_outputs();
      if ($urandom_range(0, 99) >= idle_percent) begin
        drive_cycle(1'b1, $urandom_range(0, 999) < commit_per_mille);
        sent++;
      end else begin
        drive_cycle(1'b0, 1'b0);
      end
    end
  endtask

  // A repacker drop: one block never reaches the unit and the next carries the flag
  task automatic drop_block();
    fdb_gen_skip();
    drop_next = 1'b1;
    drops_sent++;
  endtask

  task automatic drain();
    repeat (LATENCY + 4) begin
      @(negedge clk);
      check_outputs();
      drive_cycle(1'b0, 1'b0);
    end
  endtask

  // Puts the next header start at lane `lane` a few blocks ahead
  task automatic header_at(input int lane, input int blocks_ahead);
    fdb_gen_index((FRAME_LEN - lane - blocks_ahead * LANES) % FRAME_LEN);
  endtask

  // Lock at one header start lane from a reset in mid-traffic
  task automatic lock_case(input int lane, input int hits);
    int frames;
    ctrl_fs_cfg = make_fs_cfg(hits, 2, $urandom_range(60, 140));
    run_blocks($urandom_range(3, 12));
    apply_reset($urandom_range(1, 4));
    header_at(lane, $urandom_range(2, 20));
    clear_seen();
    frames = hits > 0 ? hits : 1;
    run_blocks(frames * BLOCKS_PER_FRAME + 40);
    check(lock_events == 1 && locked_blocks > 0, $sformatf(
          "header at lane %0d with K = %0d: %0d lock events, %0d locked blocks",
          lane,
          hits,
          lock_events,
          locked_blocks
          ));
  endtask

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    int lanes_to_test[$];
    passed = 0;
    failed = 0;
    reported = 0;
    cycle = 0;
    seed = 1;
    idle_percent = 15;
    commit_per_mille = 3;
    drops_sent = 0;
    blocks_checked = 0;
    index_checks = 0;
    epoch_flips = 0;
    drop_next = 1'b0;
    report_limit = 10;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("report=%d", report_limit));
    process::self().srandom(seed);
    if (fdb_init(LANES) != 0) $fatal(1, "model does not take LANES = %0d", LANES);
    fdb_gen_init(LANES, seed);
    fdb_gen_frame(int'(FMT_QPSK), 64);
    fdb_gen_channel(0, 120.0, 1.0, 0, 0, 0);
    fdb_gen_phase(0.0, 0.0, 0.0);

    rst_n = 1'b0;
    foe_fs_valid = 1'b0;
    ctrl_fs_cfg = make_fs_cfg(2, 2, 100);
    ctrl_fs_frame_cfg = make_frame_cfg(SEED_X_DEFAULT, SEED_Y_DEFAULT);
    status_hold = '0;
    next_seq = '0;
    repeat (3) @(negedge clk);
    apply_reset(2);

    // Lock at header lanes 0, 1, LANES-1 and two random lanes
    lanes_to_test = '{0, 1, LANES - 1, $urandom_range(2, LANES - 2), $urandom_range(0, LANES - 1)};
    foreach (lanes_to_test[i]) begin
      fdb_gen_channel(0, 120.0, 1.0, 0, $urandom_range(0, 3), $urandom_range(0, 3));
      lock_case(lanes_to_test[i], i == 4 ? 1 : 2);
    end

    // Other seeds, loaded in reset
    ctrl_fs_frame_cfg = make_frame_cfg(15'h1234, 15'h4321);
    fdb_gen_seeds(32'h1234, 32'h4321);
    lock_case($urandom_range(0, LANES - 1), 1);

    // A drop while locked keeps lock and moves the index by LANES
    clear_seen();
    run_blocks(300);
    drop_block();
    run_blocks(BLOCKS_PER_FRAME + 20);
    drop_block();
    run_blocks(BLOCKS_PER_FRAME);
    check(unlock_events == 0 && unlocked_blocks == 0, $sformatf(
          "drops cost lock: %0d unlock events, %0d unlocked blocks", unlock_events, unlocked_blocks
          ));

    // Loss of lock on noise, then regain
    clear_seen();
    fdb_gen_channel(1, 400.0, 1.0, 0, 0, 0);
    run_blocks(3 * BLOCKS_PER_FRAME);
    check(unlock_events == 1, $sformatf("noise gave %0d unlock events", unlock_events));
    fdb_gen_channel(0, 120.0, 1.0, 0, 0, 0);
    clear_seen();
    run_blocks(2 * BLOCKS_PER_FRAME + 40);
    check(lock_events == 1, $sformatf("regain gave %0d lock events", lock_events));
    commit_per_mille = 3;

    // Noise only from reset never locks
    fdb_gen_channel(1, 512.0, 1.0, 0, 0, 0);
    apply_reset(3);
    clear_seen();
    run_blocks(2 * BLOCKS_PER_FRAME);
    check(locked_blocks == 0 && lock_events == 0, $sformatf("noise locked %0d blocks", locked_blocks
          ));

    // Swapped polarizations are reported and never lock
    fdb_gen_channel(0, 120.0, 1.0, 1, 1, 2);
    apply_reset(2);
    header_at($urandom_range(0, LANES - 1), 5);
    clear_seen();
    run_blocks(BLOCKS_PER_FRAME + 40);
    check(swap_reports > 0 && locked_blocks == 0, $sformatf(
          "swap: %0d swapped reports, %0d locked blocks", swap_reports, locked_blocks));

    // Y late by a few symbols: pairs across a block edge, no lock
    fdb_gen_channel(0, 120.0, 1.0, 0, 0, 0);
    fdb_gen_y_delay($urandom_range(1, LANES - 1));
    apply_reset(2);
    header_at(LANES - 1, 5);
    clear_seen();
    run_blocks(BLOCKS_PER_FRAME / 2);
    header_at(0, 3);
    fdb_gen_y_delay(LANES - 1);
    run_blocks(BLOCKS_PER_FRAME / 2);
    check(straight_reports > 0 && locked_blocks == 0, $sformatf(
          "skewed headers: %0d reports, %0d locked blocks", straight_reports, locked_blocks));
    fdb_gen_y_delay(0);

    // Commits while unlocked and locked with heavy idles
    commit_per_mille = 40;
    idle_percent = 50;
    apply_reset(1);
    header_at($urandom_range(0, LANES - 1), 2);
    run_blocks(2 * BLOCKS_PER_FRAME + 40);
    drain();

    check(epoch_flips > 0, "no block carried two epochs");
    check(fdb_model_errors() == 0, $sformatf("model reported %0d errors", fdb_model_errors()));
    $display(
        "tb_framesync: LANES %0d seed %0d, %0d blocks, %0d index checks, %0d drops, %0d split epochs, %0d lane distances",
        LANES, seed, blocks_checked, index_checks, drops_sent, epoch_flips, distance_seen.num());
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_framesync failed");
    $finish;
  end

endmodule
