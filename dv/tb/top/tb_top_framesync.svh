// Frame synchronizer driven at its own inputs inside the slice, included in tb_top

  localparam int SYNC_FS_CFG_W = $bits(fs_cfg_t);
  localparam int SYNC_FRAME_CFG_W = $bits(frame_cfg_t);
  localparam int SYNC_FRAME_TAG_W = $bits(frame_tag_t);
  localparam int SYNC_STATUS_W = $bits(fs_status_t);
  localparam int SYNC_LATENCY = 10;

  import "DPI-C" function void fdb_fs_reset(
    input bit [SYNC_FS_CFG_W-1:0] fs_cfg,
    input bit [SYNC_FRAME_CFG_W-1:0] frame_cfg
  );
  import "DPI-C" function int fdb_fs_block(
    input bit [UNITS_BLOCK_W-1:0] block,
    input int tag,
    input bit [UNITS_NCO_W-1:0] nco,
    input bit [SYNC_FS_CFG_W-1:0] fs_cfg,
    input bit [SYNC_FRAME_CFG_W-1:0] frame_cfg,
    output bit [UNITS_BLOCK_W-1:0] out_block,
    output int out_tag,
    output bit [UNITS_NCO_W-1:0] out_nco,
    output bit [SYNC_FRAME_TAG_W-1:0] out_frame,
    output int out_status
  );

  typedef struct {
    bit [UNITS_BLOCK_W-1:0] block;
    block_tag_t tag;
    bit [UNITS_NCO_W-1:0] nco;
    bit [SYNC_FRAME_TAG_W-1:0] frame;
    bit [SYNC_STATUS_W-1:0] status;
    longint due;
  } sync_expected_t;

  // Unit inputs, forced onto the instance ports
  logic sync_in_valid;
  symbol_block_t sync_in_block;
  block_tag_t sync_in_tag;
  nco_tag_t sync_in_nco;
  fs_cfg_t sync_cfg;
  frame_cfg_t sync_frame_cfg;

  int sync_idle_percent;
  int sync_commit_per_mille;
  bit sync_drop_next;
  logic [SEQ_W-1:0] sync_next_seq;
  sync_expected_t sync_expected_queue[$];
  fs_status_t sync_status_hold;
  int sync_locked_blocks;
  int sync_unlocked_blocks;
  int sync_lock_events;
  int sync_unlock_events;
  int sync_swap_reports;
  int sync_straight_reports;
  int sync_index_checks;
  int sync_epoch_flips;
  int sync_blocks_checked;
  int sync_drops_sent;
  int sync_distance_seen[int];
  bit sync_active;
  int sync_left;

  function automatic void sync_clear_seen();
    sync_locked_blocks = 0;
    sync_unlocked_blocks = 0;
    sync_lock_events = 0;
    sync_unlock_events = 0;
    sync_swap_reports = 0;
    sync_straight_reports = 0;
  endfunction

  function automatic fs_cfg_t sync_make_cfg(input int hits, input int misses, input int threshold);
    fs_cfg_t cfg;
    cfg.lock_hits = 4'(hits);
    cfg.unlock_misses = 4'(misses);
    cfg.threshold = 8'(threshold);
    return cfg;
  endfunction

  // Only the seeds matter here, the other fields change to show they are ignored
  function automatic frame_cfg_t sync_make_frame_cfg(input logic [PRBS_W-1:0] seed_x,
                                                     input logic [PRBS_W-1:0] seed_y);
    frame_cfg_t cfg;
    cfg = frame_cfg_t'({($bits(frame_cfg_t) / 32 + 1) {$urandom}});
    cfg.seed_x = seed_x;
    cfg.seed_y = seed_y;
    return cfg;
  endfunction

  task automatic sync_drive_cycle(input bit send_block, input bit commit);
    bit [UNITS_BLOCK_W-1:0] block_bits;
    bit [UNITS_BLOCK_W-1:0] out_bits;
    bit [UNITS_NCO_W-1:0] nco_bits;
    bit [UNITS_NCO_W-1:0] out_nco;
    bit [SYNC_FRAME_TAG_W-1:0] out_frame;
    block_tag_t tag;
    int out_tag;
    int out_status;
    if (send_block) begin
      void'(fdb_gen_block(block_bits, int'(sync_next_seq)));
      nco_bits = UNITS_NCO_W'({$urandom, $urandom});
      tag.seq = sync_next_seq;
      tag.commit = commit;
      tag.drop = sync_drop_next;
      sync_drop_next = 1'b0;
      if (commit) sync_frame_cfg = sync_make_frame_cfg(sync_frame_cfg.seed_x, sync_frame_cfg.seed_y);
      if (fdb_fs_block(
              block_bits,
              int'(tag),
              nco_bits,
              sync_cfg,
              sync_frame_cfg,
              out_bits,
              out_tag,
              out_nco,
              out_frame,
              out_status
          ) != 0) begin
        sync_expected_t item;
        item.block = out_bits;
        item.tag = block_tag_t'(out_tag);
        item.nco = out_nco;
        item.frame = out_frame;
        item.status = SYNC_STATUS_W'(out_status);
        item.due = cycle + longint'(SYNC_LATENCY);
        sync_expected_queue.push_back(item);
      end
      sync_in_valid <= 1'b1;
      sync_in_block <= symbol_block_t'(block_bits);
      sync_in_tag <= tag;
      sync_in_nco <= nco_tag_t'(nco_bits);
      sync_next_seq <= sync_next_seq + 1'b1;
    end else begin
      sync_in_valid <= 1'b0;
      sync_in_block <= symbol_block_t'(UNITS_BLOCK_W'({(UNITS_BLOCK_W / 32 + 1) {$urandom}}));
      sync_in_tag   <= block_tag_t'($urandom);
      sync_in_nco   <= nco_tag_t'(UNITS_NCO_W'({$urandom, $urandom}));
    end
  endtask

  // Checks that do not rely on the model, on what the model and the unit agreed on
  function automatic void sync_observe(input frame_tag_t frame, input block_tag_t tag,
                                       input fs_status_t status);
    if (frame.lock) begin
      int true_index;
      true_index = fdb_gen_tx_index(int'(tag.seq));
      sync_locked_blocks++;
      check(int'(frame.index) == true_index, $sformatf(
            "locked index %0d, the stream is at %0d", frame.index, true_index));
      sync_index_checks++;
    end else begin
      sync_unlocked_blocks++;
    end
    if (status.locked_event) sync_lock_events++;
    if (status.unlocked_event) sync_unlock_events++;
    if (status.header_found && status.swap) sync_swap_reports++;
    if (status.header_found && !status.swap) begin
      sync_straight_reports++;
      sync_distance_seen[int'(status.lane_distance)] = 1;
    end
    if (frame.epoch != {LANES{frame.epoch[0]}}) sync_epoch_flips++;
  endfunction

  task automatic sync_check_outputs();
    fs_status_t expected_status;
    expected_status = sync_status_hold;
    expected_status.locked_event = 1'b0;
    expected_status.unlocked_event = 1'b0;
    expected_status.header_found = 1'b0;
    if (dut.u_framesync.fs_cpr_valid) begin
      if (sync_expected_queue.size() == 0) begin
        check(0, "FS output block with none expected");
      end else begin
        sync_expected_t item;
        frame_tag_t frame;
        item  = sync_expected_queue.pop_front();
        frame = dut.u_framesync.fs_cpr_frame;
        check(dut.u_framesync.fs_cpr_block == symbol_block_t'(item.block), $sformatf(
              "FS block seq %0d differs", item.tag.seq));
        check(dut.u_framesync.fs_cpr_tag == item.tag, $sformatf(
              "FS tag %h expected %h", dut.u_framesync.fs_cpr_tag, item.tag));
        check(dut.u_framesync.fs_cpr_nco == nco_tag_t'(item.nco), $sformatf(
              "FS nco seq %0d differs", item.tag.seq));
        check(frame == frame_tag_t'(item.frame), $sformatf(
              "FS frame tag seq %0d: lock %0d index %0d epoch %h cfg_epoch %0d, expected %p",
              item.tag.seq,
              frame.lock,
              frame.index,
              frame.epoch,
              frame.cfg_epoch,
              frame_tag_t'(item.frame)
              ));
        check(cycle == item.due, $sformatf(
              "FS seq %0d left at cycle %0d, expected %0d", item.tag.seq, cycle, item.due));
        expected_status = fs_status_t'(item.status);
        sync_status_hold = expected_status;
        sync_observe(frame_tag_t'(item.frame), item.tag, expected_status);
        sync_blocks_checked++;
      end
    end
    if (dut.u_framesync.fs_ctrl_status != expected_status)
      check(0, $sformatf("FS status %p expected %p", dut.u_framesync.fs_ctrl_status,
                         expected_status));
    if (sync_expected_queue.size() > 0 && cycle > sync_expected_queue[0].due) begin
      check(0, $sformatf("FS seq %0d never left", sync_expected_queue[0].tag.seq));
      void'(sync_expected_queue.pop_front());
    end
  endtask

  // Slice reset from the pin, held until the unit's synchronized reset releases
  task automatic sync_reset(input int cycles);
    sync_active = 1'b0;
    sync_in_valid <= 1'b0;
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      check(dut.u_framesync.fs_cpr_valid !== 1'b1, "FS output valid during reset");
    end
    sync_expected_queue.delete();
    sync_status_hold = '0;
    sync_next_seq <= '0;
    sync_drop_next = 1'b0;
    fdb_fs_reset(sync_cfg, sync_frame_cfg);
    rst_n = 1'b1;
    while (dut.u_framesync.rst_n !== 1'b1) begin
      @(negedge clk);
      check(dut.u_framesync.fs_cpr_valid !== 1'b1, "FS output valid during reset");
    end
    sync_active = 1'b1;
  endtask

  // One cycle of the unit's traffic per clock while the test runs, so the per-cycle code is
  // generated once rather than at every call below
  always @(negedge clk) begin
    if (sync_active) begin
      sync_check_outputs();
      if (sync_left > 0 && $urandom_range(0, 99) >= sync_idle_percent) begin
        sync_drive_cycle(1'b1, $urandom_range(0, 999) < sync_commit_per_mille);
        sync_left--;
      end else begin
        sync_drive_cycle(1'b0, 1'b0);
      end
    end
  end

  task automatic sync_run_blocks(input int count);
    sync_left = count;
    wait (sync_left == 0);
  endtask

  // A repacker drop: one block never reaches the unit and the next carries the flag
  task automatic sync_drop_block();
    fdb_gen_skip();
    sync_drop_next = 1'b1;
    sync_drops_sent++;
  endtask

  task automatic sync_drain();
    repeat (SYNC_LATENCY + 4) @(negedge clk);
  endtask

  // Puts the next header start at the given lane a few blocks ahead
  task automatic sync_header_at(input int lane, input int blocks_ahead);
    fdb_gen_index((FRAME_LEN - lane - blocks_ahead * LANES) % FRAME_LEN);
  endtask

  // Lock at one header start lane from a reset in mid-traffic
  task automatic sync_lock_case(input int lane, input int hits);
    int frames;
    sync_cfg = sync_make_cfg(hits, 2, $urandom_range(60, 140));
    sync_run_blocks($urandom_range(3, 12));
    sync_reset($urandom_range(1, 4));
    sync_header_at(lane, $urandom_range(2, 20));
    sync_clear_seen();
    frames = hits > 0 ? hits : 1;
    sync_run_blocks(frames * FRAME_LEN / LANES + 40);
    check(sync_lock_events == 1 && sync_locked_blocks > 0, $sformatf(
          "header at lane %0d with K = %0d: %0d lock events, %0d locked blocks",
          lane,
          hits,
          sync_lock_events,
          sync_locked_blocks
          ));
  endtask

  // Lock at header lanes 0, 1, LANES - 1 and random lanes, other seeds, drops while locked, loss
  // and regain, noise, swapped and skewed headers, commits while unlocked and locked
  task automatic test_framesync();
    int lanes_to_test[$];
    sync_idle_percent = 15;
    sync_commit_per_mille = 3;
    sync_drops_sent = 0;
    sync_blocks_checked = 0;
    sync_index_checks = 0;
    sync_epoch_flips = 0;
    sync_drop_next = 1'b0;
    watchdog_limit = cycle + 64'd60 * FRAME_LEN / LANES;
    check(fdb_init(LANES) == 0, "block model accepts the build size");
    fdb_gen_init(LANES, seed);
    fdb_gen_frame(int'(FMT_QPSK), 64);
    fdb_gen_channel(0, 120.0, 1.0, 0, 0, 0);
    fdb_gen_phase(0.0, 0.0, 0.0);

    sync_in_valid = 1'b0;
    sync_in_block = '0;
    sync_in_tag = '0;
    sync_in_nco = '0;
    sync_cfg = sync_make_cfg(2, 2, 100);
    sync_frame_cfg = sync_make_frame_cfg(SEED_X_DEFAULT, SEED_Y_DEFAULT);
    sync_status_hold = '0;
    sync_next_seq = '0;
    force dut.u_framesync.foe_fs_valid = sync_in_valid;
    force dut.u_framesync.foe_fs_block = sync_in_block;
    force dut.u_framesync.foe_fs_tag = sync_in_tag;
    force dut.u_framesync.foe_fs_nco = sync_in_nco;
    force dut.u_framesync.ctrl_fs_cfg = sync_cfg;
    force dut.u_framesync.ctrl_fs_frame_cfg = sync_frame_cfg;
    // Carrier recovery runs on this traffic, and its feedback must not reach the idle units
    force dut.u_equalizer.cpr_eq_error = '0;
    force dut.u_freq.cpr_foe_freq = '0;
    sync_reset(2);

    // Lock at header lanes 0, 1, LANES - 1 and two random lanes
    lanes_to_test = '{0, 1, LANES - 1, $urandom_range(2, LANES - 2), $urandom_range(0, LANES - 1)};
    foreach (lanes_to_test[i]) begin
      fdb_gen_channel(0, 120.0, 1.0, 0, $urandom_range(0, 3), $urandom_range(0, 3));
      sync_lock_case(lanes_to_test[i], i == 4 ? 1 : 2);
    end

    // Other seeds, loaded in reset
    sync_frame_cfg = sync_make_frame_cfg(15'h1234, 15'h4321);
    fdb_gen_seeds(32'h1234, 32'h4321);
    sync_lock_case($urandom_range(0, LANES - 1), 1);

    // A drop while locked keeps lock and moves the index by LANES
    sync_clear_seen();
    sync_run_blocks(300);
    sync_drop_block();
    sync_run_blocks(FRAME_LEN / LANES + 20);
    sync_drop_block();
    sync_run_blocks(FRAME_LEN / LANES);
    check(sync_unlock_events == 0 && sync_unlocked_blocks == 0, $sformatf(
          "drops cost lock: %0d unlock events, %0d unlocked blocks",
          sync_unlock_events,
          sync_unlocked_blocks
          ));

    // Loss of lock on noise, then regain
    sync_clear_seen();
    fdb_gen_channel(1, 400.0, 1.0, 0, 0, 0);
    sync_run_blocks(3 * FRAME_LEN / LANES);
    check(sync_unlock_events == 1, $sformatf("noise gave %0d unlock events", sync_unlock_events));
    fdb_gen_channel(0, 120.0, 1.0, 0, 0, 0);
    sync_clear_seen();
    sync_run_blocks(2 * FRAME_LEN / LANES + 40);
    check(sync_lock_events == 1, $sformatf("regain gave %0d lock events", sync_lock_events));

    // Noise only from reset never locks
    fdb_gen_channel(1, 512.0, 1.0, 0, 0, 0);
    sync_reset(3);
    sync_clear_seen();
    sync_run_blocks(2 * FRAME_LEN / LANES);
    check(sync_locked_blocks == 0 && sync_lock_events == 0, $sformatf(
          "noise locked %0d blocks", sync_locked_blocks));

    // Swapped polarizations are reported and never lock
    fdb_gen_channel(0, 120.0, 1.0, 1, 1, 2);
    sync_reset(2);
    sync_header_at($urandom_range(0, LANES - 1), 5);
    sync_clear_seen();
    sync_run_blocks(FRAME_LEN / LANES + 40);
    check(sync_swap_reports > 0 && sync_locked_blocks == 0, $sformatf(
          "swap: %0d swapped reports, %0d locked blocks", sync_swap_reports, sync_locked_blocks));

    // Y late by a few symbols: pairs across a block edge, no lock
    fdb_gen_channel(0, 120.0, 1.0, 0, 0, 0);
    fdb_gen_y_delay($urandom_range(1, LANES - 1));
    sync_reset(2);
    sync_header_at(LANES - 1, 5);
    sync_clear_seen();
    sync_run_blocks(FRAME_LEN / LANES / 2);
    sync_header_at(0, 3);
    fdb_gen_y_delay(LANES - 1);
    sync_run_blocks(FRAME_LEN / LANES / 2);
    check(sync_straight_reports > 0 && sync_locked_blocks == 0, $sformatf(
          "skewed headers: %0d reports, %0d locked blocks",
          sync_straight_reports,
          sync_locked_blocks
          ));
    fdb_gen_y_delay(0);

    // Commits while unlocked and locked with heavy idles
    sync_commit_per_mille = 40;
    sync_idle_percent = 50;
    sync_reset(1);
    sync_header_at($urandom_range(0, LANES - 1), 2);
    sync_run_blocks(2 * FRAME_LEN / LANES + 40);
    sync_drain();
    sync_active = 1'b0;

    release dut.u_framesync.foe_fs_valid;
    release dut.u_framesync.foe_fs_block;
    release dut.u_framesync.foe_fs_tag;
    release dut.u_framesync.foe_fs_nco;
    release dut.u_framesync.ctrl_fs_cfg;
    release dut.u_framesync.ctrl_fs_frame_cfg;
    release dut.u_equalizer.cpr_eq_error;
    release dut.u_freq.cpr_foe_freq;
    check(sync_epoch_flips > 0, "no block carried two epochs");
    check(fdb_model_errors() == 0, $sformatf("block model reported %0d errors",
                                             fdb_model_errors()));
    $display("framesync: %0d blocks, %0d index checks, %0d drops, %0d split epochs, %0d distances",
             sync_blocks_checked, sync_index_checks, sync_drops_sent, sync_epoch_flips,
             sync_distance_seen.num());
  endtask
