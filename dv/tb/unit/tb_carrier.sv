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
  int latency_block = 127;
  int latency_freq = 127;
  int latency_error = 127;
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
  import "DPI-C" function int fdb_gen_tx_index(input int slot);
  import "DPI-C" function void fdb_gen_step(
    input int  index,
    input real turns
  );
  import "DPI-C" function int fdb_cpr_status();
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
    cpr_status_t status;
    longint due;
  } expected_block_t;

  // Search settings that make_cfg writes into every new configuration
  typedef struct {
    int window_n;
    int ml_stages;
    bit bps_16;
    bit triangular;
  } search_t;

  typedef struct {
    error_fb_t error;
    longint due;
  } expected_error_t;

  typedef struct {
    freq_fb_t freq;
    longint   due;
  } expected_freq_t;

  `include "fd_tb_clock.svh"

  // The unit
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
  search_t search;
  bit blind_mode;
  // blocks after the first header of their lock interval, for the phase check in blind mode
  bit anchored_at[1024];
  bit anchored_now;
  string only;
  int frame_starts;
  // slips and quarter-turn bursts
  int slips_expected;
  int slips_seen;
  int slips_seen_pol[2];
  bit show_slips;
  int slip_blocks[$];
  bit burst_check_on;
  bit phase_check_on;
  int burst_low;
  int burst_high;
  int burst_inside;
  int burst_outside;
  // hard-decision errors and quarter-turn runs of the accuracy measurement
  bit measure_on;
  int measure_format;
  longint measure_bits;
  longint measure_errors;
  real run_window[2][16][2];
  int run_fill[2];
  int run_length[2];
  bit run_pilot[2];
  int run_longest;
  int runs_over_pilot;
  int measure_spacing;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reported < report_limit) begin
        reported++;
        $display("FAIL cycle %0d: %s", cycle, what);
      end
      // Deliberate test bugs stop at their first failed check
      if ($test$plusargs("stop_on_fail")) begin
        $display("%0d passed, %0d failed", passed, failed);
        $fatal(1, "stopped at the first failed check");
      end
    end
  endfunction

  function automatic frame_cfg_t make_cfg(input int format, input int spacing, input int avg_m);
    frame_cfg_t cfg;
    // fields the unit does not read take random values to show they are ignored
    cfg = frame_cfg_t'({($bits(frame_cfg_t) / 32 + 1) {$urandom}});
    cfg.format = format_e'(format);
    cfg.spacing = SPACING_W'(spacing);
    cfg.seed_x = SEED_X_DEFAULT;
    cfg.seed_y = SEED_Y_DEFAULT;
    cfg.avg_m = 2'(avg_m);
    cfg.window_n = 4'(search.window_n);
    cfg.ml_stages = 2'(search.ml_stages);
    cfg.bps_16 = search.bps_16;
    cfg.triangular = search.triangular;
    cfg.blind = blind_mode;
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
    int leaves;
    freq_fb_t freq;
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
      anchored_at[next_seq] = lock_now && anchored_now;
      if (!lock_now) anchored_now = 1'b0;
      else if (index0 % FRAME_LEN > (index0 + LANES - 1) % FRAME_LEN || index0 % FRAME_LEN == 0)
        anchored_now = 1'b1;
      leaves = fdb_cpr_block(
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
      );

      // the frequency error leaves with its block
      freq = freq_fb_t'(out_freq);
      if (freq.valid) begin
        freq_queue.push_back('{freq, cycle + longint'(latency_freq)});
        if (locked_at[freq.seq] && run_at[freq.seq] > steady_needed &&
            locked_run == run_at[freq.seq] + CPR_LOOKAHEAD_BLOCKS) begin
          freq_sum += real'(freq.error);
          freq_count++;
        end
      end

      if (leaves != 0) begin
        expected_block_t item;
        error_fb_t error;
        frame_tag_t out_frame_tag;
        item.block = out_bits;
        item.tag   = block_tag_t'(out_tag);
        item.frame = out_frame;
        item.status = cpr_status_t'(fdb_cpr_status());
        item.due   = cycle + longint'(latency_block);
        if (item.status.slip_x || item.status.slip_y) slip_blocks.push_back(int'(item.tag.seq));
        slips_seen += int'(item.status.slip_x) + int'(item.status.slip_y);
        slips_seen_pol[0] += int'(item.status.slip_x);
        slips_seen_pol[1] += int'(item.status.slip_y);
        if (show_slips && (item.status.slip_x || item.status.slip_y))
          $display("tb_carrier: slip X %0d Y %0d in seq %0d, first index %0d", item.status.slip_x,
                   item.status.slip_y, item.tag.seq, fdb_gen_tx_index(int'(item.tag.seq)));
        out_frame_tag = frame_tag_t'(out_frame);
        if (burst_check_on && out_frame_tag.lock)
          burst_check(item.tag.seq, symbol_block_t'(out_bits));
        if (measure_on && out_frame_tag.lock && run_at[item.tag.seq] > steady_needed)
          measure_block(item.tag.seq, symbol_block_t'(out_bits));
        block_queue.push_back(item);
        error = error_fb_t'(out_error);
        if (error.valid) error_queue.push_back('{error, cycle + longint'(latency_error)});
        // a block is steady when it and the look-ahead after it stayed locked
        if (phase_check_on && locked_at[item.tag.seq] && run_at[item.tag.seq] > steady_needed &&
            (!blind_mode || anchored_at[item.tag.seq]) &&
            locked_run == run_at[item.tag.seq] + CPR_LOOKAHEAD_BLOCKS)
          phase_check(item.tag.seq, symbol_block_t'(out_bits));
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

  // Symbols turned by a quarter against the transmitted ones, by frame index
  function automatic void burst_check(input logic [SEQ_W-1:0] seq, input symbol_block_t block);
    int index0;
    index0 = fdb_gen_tx_index(int'(seq));
    for (int l = 0; l < LANES; l++) begin
      int index;
      index = (index0 + l) % FRAME_LEN;
      for (int p = 0; p < 2; p++) begin
        real z_re;
        real z_im;
        real t_re;
        real t_im;
        real angle;
        if (p == 0) begin
          z_re = real'(block.x[l].re);
          z_im = real'(block.x[l].im);
        end else begin
          z_re = real'(block.y[l].re);
          z_im = real'(block.y[l].im);
        end
        t_re  = real'(fdb_gen_tx(int'(seq), p, l, 0));
        t_im  = real'(fdb_gen_tx(int'(seq), p, l, 1));
        angle = $atan2(z_im * t_re - z_re * t_im, z_re * t_re + z_im * t_im) / TWO_PI;
        if (angle > 0.125 || angle < -0.125) begin
          if (index > burst_low && index < burst_high) begin
            burst_inside++;
          end else begin
            burst_outside++;
            check(0, $sformatf("index %0d of pol %0d turned by %f outside the burst window %0d to %0d",
                               index, p, angle, burst_low, burst_high));
          end
        end
      end
    end
  endfunction

  // Bit errors of one coordinate decided on the grid of a format, Gray labels per dimension
  function automatic int coordinate_errors(input int value, input int sent, input int format);
    int unit;
    int levels;
    int decided;
    int index_decided;
    int index_sent;
    int gray_decided;
    int gray_sent;
    unit = format == FORMAT_16QAM ? 229 : format == FORMAT_64QAM ? 112 : 512;
    levels = format == FORMAT_16QAM ? 4 : format == FORMAT_64QAM ? 8 : 2;
    decided = int'($floor(real'(value) / real'(2 * unit)));
    if (decided < -levels / 2) decided = -levels / 2;
    if (decided > levels / 2 - 1) decided = levels / 2 - 1;
    index_decided = decided + levels / 2;
    index_sent = (sent / unit + levels - 1) / 2;
    gray_decided = index_decided ^ (index_decided >> 1);
    gray_sent = index_sent ^ (index_sent >> 1);
    return $countones(gray_decided ^ gray_sent);
  endfunction

  // Payload bit errors, and runs of symbols turned by a quarter from 16-symbol sliding sums
  function automatic void measure_block(input logic [SEQ_W-1:0] seq, input symbol_block_t block);
    int index0;
    index0 = fdb_gen_tx_index(int'(seq));
    for (int l = 0; l < LANES; l++) begin
      int index;
      bit pilot;
      index = (index0 + l) % FRAME_LEN;
      pilot = index >= HEADER_LEN && (index - HEADER_LEN) % measure_spacing == 0;
      for (int p = 0; p < 2; p++) begin
        int z_re;
        int z_im;
        int t_re;
        int t_im;
        real sum_re;
        real sum_im;
        real angle;
        int slot;
        z_re = p == 0 ? int'(block.x[l].re) : int'(block.y[l].re);
        z_im = p == 0 ? int'(block.x[l].im) : int'(block.y[l].im);
        t_re = fdb_gen_tx(int'(seq), p, l, 0);
        t_im = fdb_gen_tx(int'(seq), p, l, 1);
        if (index >= HEADER_LEN && !pilot) begin
          measure_errors += longint'(coordinate_errors(z_re, t_re, measure_format))
              + longint'(coordinate_errors(z_im, t_im, measure_format));
          measure_bits += measure_format == FORMAT_64QAM ? 6 : measure_format == FORMAT_16QAM ? 4 : 2;
        end
        slot = run_fill[p] % 16;
        run_window[p][slot][0] = real'(z_re) * real'(t_re) + real'(z_im) * real'(t_im);
        run_window[p][slot][1] = real'(z_im) * real'(t_re) - real'(z_re) * real'(t_im);
        run_fill[p]++;
        if (run_fill[p] < 16) continue;
        sum_re = 0.0;
        sum_im = 0.0;
        for (int k = 0; k < 16; k++) begin
          sum_re += run_window[p][k][0];
          sum_im += run_window[p][k][1];
        end
        angle = $atan2(sum_im, sum_re) / TWO_PI;
        if (angle > 0.125 || angle < -0.125) begin
          run_length[p]++;
          if (pilot) run_pilot[p] = 1'b1;
        end else if (run_length[p] > 0) begin
          if (run_length[p] > run_longest) run_longest = run_length[p];
          if (run_pilot[p]) runs_over_pilot++;
          run_length[p] = 0;
          run_pilot[p] = 1'b0;
        end
      end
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
        check(cpr_ctrl_status == item.status, $sformatf(
              "slip status %b for seq %0d, expected %b", cpr_ctrl_status, item.tag.seq, item.status));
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
    if (!cpr_dm_valid && cpr_ctrl_status != '0) check(0, "slip status without an output block");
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

  // The mean frequency error must match the injected ramp, in frequency word units per 128
  // symbols, so a block of LANES symbols carries LANES / 128 of it
  function automatic void freq_report(input string where);
    real expected;
    real mean;
    expected = injected_freq * 4294967296.0 * real'(LANES) / 128.0;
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

  // Pilot stage sections with the search on: pilots on lane 0 and a half turn at block edges,
  // a commit, pilots on the last lane, idles, a drop and a reset, every frame start lane
  task automatic test_base();
    frame_cfg_t cfg;
    search = '{window_n: 3, ml_stages: 0, bps_16: 1'b0, triangular: 1'b0};
    cfg = make_cfg(FORMAT_QPSK, 16, 0);
    ctrl_cpr_frame_cfg = cfg;
    fdb_gen_frame(FORMAT_QPSK, 16);
    fdb_gen_index(FRAME_LEN - 8 * LANES);
    set_ramp(1.0 / 4096.0, 40, 0.0);
    set_bound(cfg);
    apply_reset(2);
    lock_now = 1'b1;
    run_blocks(BLOCKS_PER_FRAME + 200);
    freq_report("S = 16, M = 0");

    search = '{window_n: 15, ml_stages: 2, bps_16: 1'b1, triangular: 1'b1};
    cfg = make_cfg(FORMAT_16QAM, 128, 2);
    set_bound(cfg);
    commit_block(cfg);
    run_blocks(BLOCKS_PER_FRAME / 2);
    relock_at(FRAME_LEN - 20 * LANES + 1, cfg);
    // a slower ramp, so that one pair of pilots 128 symbols apart stays inside 24 bits
    set_ramp(1.0 / 16384.0, 40, 0.00002);
    freq_sum   = 0.0;
    freq_count = 0;
    run_blocks(BLOCKS_PER_FRAME + 100);
    freq_report("S = 128, M = 2");

    idle_percent = 60;
    search = '{window_n: 7, ml_stages: 1, bps_16: 1'b1, triangular: 1'b0};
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

    set_ramp(-1.0 / 8192.0, 7, 0.0001);
    for (int lane = 0; lane < frame_starts; lane++) begin
      search = '{window_n: $urandom_range(0, 15), ml_stages: $urandom_range(0, 3),
                 bps_16: 1'($urandom), triangular: 1'($urandom)};
      cfg = make_cfg($urandom_range(0, 1), 16, $urandom_range(0, 2));
      set_bound(cfg);
      relock_at((FRAME_LEN - lane - 6 * LANES) % FRAME_LEN, cfg);
      run_blocks(CPR_LOOKAHEAD_BLOCKS + 20);
    end

    // Lock starts in the middle of a header group, so the lanes before it in the group's sum
    // come from an unlocked block and must count as zero
    for (int group = 0; group < 4; group++) begin
      cfg = make_cfg(FORMAT_QPSK, 16, group % 3);
      set_bound(cfg);
      relock_at(16 * group + 8, cfg);
      run_blocks(CPR_LOOKAHEAD_BLOCKS + 20);
    end
  endtask

  // Every N, B, shape and stage count with spacings, formats and M at random, bit-exact only
  task automatic test_sweep();
    frame_cfg_t cfg;
    phase_check_on = 1'b0;
    set_ramp(1.0 / 8192.0, 7, 0.0002);
    for (int round = 0; round < 32; round++) begin
      idle_percent = $urandom_range(0, 50);
      search = '{window_n: round % 16, ml_stages: (round / 2) % 4, bps_16: 1'(round / 16),
                 triangular: 1'(round % 2)};
      cfg = make_cfg($urandom_range(0, 3), $urandom_range(16, 128), $urandom_range(0, 3));
      if (round == 5) cfg.spacing = 8'($urandom_range(0, 15));
      if (round == 9) cfg.spacing = 8'($urandom_range(129, 255));
      set_bound(cfg);
      relock_at($urandom_range(0, FRAME_LEN - 1), cfg);
      run_blocks(CPR_LOOKAHEAD_BLOCKS + 60);
    end
  endtask

  // N = 0 and N = 15 with two ML stages, pilots on lane 0 and on the last lane, and the
  // phase crossing a half turn between the last lane of one block and lane 0 of the next
  task automatic test_edges();
    frame_cfg_t cfg;
    phase_check_on = 1'b0;
    for (int round = 0; round < 4; round++) begin
      int spacing;
      int pilot_lane;
      search = '{window_n: round < 2 ? 0 : 15, ml_stages: 2, bps_16: 1'(round), triangular: 1'(round / 2)};
      spacing = LANES < 16 ? 16 : LANES;
      cfg = make_cfg(round % 2 == 0 ? FORMAT_16QAM : FORMAT_64QAM, spacing, round % 3);
      set_bound(cfg);
      // pilot indices 64 + k S fall on lane 0 or on lane LANES - 1
      pilot_lane = round % 2 == 0 ? 0 : LANES - 1;
      relock_at((FRAME_LEN - 10 * LANES + 64 - pilot_lane) % FRAME_LEN, cfg);
      set_ramp(round % 2 == 0 ? 1.0 / 4096.0 : -1.0 / 8192.0, 30, 0.0);
      run_blocks(BLOCKS_PER_FRAME / 2 + 60);
    end
  endtask

  // One quarter-turn step between two pilots, with no noise on the phase. The pilot phase
  // ramps across the step and the offset crosses the quarter-turn fold inside that pilot
  // interval, so every turned symbol must lie between the two pilots, and the count must turn
  // at the fold and flag the slip at the next pilot in both polarizations.
  task automatic wait_slip(input int spacing, input int step_index, input real turns);
    int next_pilot;
    int slips_before[2];
    next_pilot = HEADER_LEN + ((step_index - HEADER_LEN) / spacing + 1) * spacing;
    fdb_gen_step(step_index, turns);
    burst_low = next_pilot - spacing;
    burst_high = next_pilot;
    burst_check_on = 1'b1;
    slips_before = slips_seen_pol;
    // the step index may have just passed, so the pilot after it can be a frame away
    run_blocks(BLOCKS_PER_FRAME + (spacing + 16) / LANES + CPR_LOOKAHEAD_BLOCKS + 4);
    burst_check_on = 1'b0;
    check(slips_seen_pol[0] == slips_before[0] + 1 && slips_seen_pol[1] == slips_before[1] + 1,
          $sformatf("N %0d, %0d ML stages, S %0d, M %0d: %0d X and %0d Y slip flags, step %f at %0d",
                    search.window_n, search.ml_stages, spacing, int'(ctrl_cpr_frame_cfg.avg_m),
                    slips_seen_pol[0] - slips_before[0], slips_seen_pol[1] - slips_before[1], turns,
                    step_index));
  endtask

  // Rounds without ML stages, then a commit inside a slip interval (slip), or rounds with one
  // and two ML stages and a drawn round with none (slip_ml, also run as a seed sweep)
  task automatic test_slip(input bit ml);
    // window N, ML stages, S, M, format, triangular
    int rounds[11][6] = '{
        '{4, 0, 64, 0, FORMAT_16QAM, 0},
        '{10, 0, 64, 0, FORMAT_QPSK, 1},
        '{15, 0, 128, 0, FORMAT_16QAM, 0},
        '{7, 2, 128, 0, FORMAT_QPSK, 1},
        '{7, 1, 32, 0, FORMAT_64QAM, 0},
        '{15, 1, 128, 2, FORMAT_16QAM, 1},
        '{11, 2, 32, 1, FORMAT_64QAM, 1},
        '{15, 2, 64, 2, FORMAT_QPSK, 0},
        '{0, 1, 0, 0, 0, 0},
        '{0, 2, 0, 0, 0, 0},
        '{0, 0, 0, 0, 0, 0}
    };
    frame_cfg_t cfg;
    int spacing;
    int slips_before;
    phase_check_on = 1'b0;
    fdb_gen_channel(0, 6.0, 1.0, 0, 0, 0);
    fdb_gen_phase(0.03, 0.0, 0.0);
    injected_freq = 0.0;

    // the last three rounds draw N, S, M, format and shape
    for (int round = 8; round < 10; round++) begin
      rounds[round][0] = $urandom_range(7, 15);
      rounds[round][2] = $urandom_range(32, 128);
      rounds[round][3] = $urandom_range(0, 2);
      rounds[round][4] = $urandom_range(0, 2);
      rounds[round][5] = $urandom_range(0, 1);
    end

    for (int round = 0; round < 11; round++) begin
      int pilot;
      if (ml ? round < 3 : round > 2) continue;
      // The round without ML stages draws last, so the earlier rounds keep the stimulus of
      // their seeds
      if (round == 10) begin
        rounds[round][0] = $urandom_range(7, 15);
        rounds[round][2] = $urandom_range(32, 128);
        rounds[round][3] = $urandom_range(0, 2);
        rounds[round][4] = $urandom_range(0, 2);
        rounds[round][5] = $urandom_range(0, 1);
      end
      spacing = rounds[round][2];
      search = '{window_n: rounds[round][0], ml_stages: rounds[round][1], bps_16: 1'b1,
                 triangular: 1'(rounds[round][5])};
      cfg = make_cfg(rounds[round][4], spacing, rounds[round][3]);
      relock_at($urandom_range(0, FRAME_LEN - 1), cfg);
      run_blocks(2 * CPR_LOOKAHEAD_BLOCKS);
      pilot = HEADER_LEN + spacing * $urandom_range(10, 100);
      wait_slip(spacing, pilot + 2, 0.25);
      wait_slip(spacing, pilot + spacing / 2 - 3, -0.25);
    end
    if (ml) return;

    // A commit from QPSK to 64QAM lands at the frame start inside the interval of a slip,
    // between the last pilot of one frame and the first header group of the next
    search = '{window_n: 4, ml_stages: 0, bps_16: 1'b1, triangular: 1'b0};
    cfg = make_cfg(FORMAT_QPSK, 32, 0);
    relock_at(4000, cfg);
    run_blocks(2 * CPR_LOOKAHEAD_BLOCKS);
    slips_before = slips_seen;
    fdb_gen_step(HEADER_LEN + 32 * ((FRAME_LEN - 1 - HEADER_LEN) / 32) + 2, 0.25);
    while (fdb_gen_current_index() < FRAME_LEN - 3 * LANES) run_blocks(1);
    commit_block(make_cfg(FORMAT_64QAM, 32, 0));
    run_blocks(BLOCKS_PER_FRAME / 4 + CPR_LOOKAHEAD_BLOCKS);
    check(slips_seen > slips_before, "no slip flag for the step across the commit");
  endtask

  // Design review case DR-11: N = 15, two ML stages, S = 128, M = 2, quarter-turn steps one
  // symbol after a pilot on the last lane of a block, so the fold is crossed on a block edge
  task automatic test_dr11();
    frame_cfg_t cfg;
    phase_check_on = 1'b0;
    fdb_gen_channel(0, 6.0, 1.0, 0, 0, 0);
    fdb_gen_phase(0.07, 0.0, 0.0);
    injected_freq = 0.0;
    search = '{window_n: 15, ml_stages: 2, bps_16: 1'b1, triangular: 1'b0};
    cfg = make_cfg(FORMAT_16QAM, 128, 2);
    relock_at((FRAME_LEN - 20 * LANES + 1) % FRAME_LEN, cfg);
    run_blocks(2 * CPR_LOOKAHEAD_BLOCKS);
    for (int round = 0; round < 3; round++)
      wait_slip(128, HEADER_LEN + 128 * (3 + 4 * round) + 1, round == 1 ? -0.25 : 0.25);
  endtask

  // Wiener phase noise and a residual frequency without slips; the phase of every steady
  // block must stay within the bound against the injected phase
  task automatic test_wiener();
    frame_cfg_t cfg;
    slips_expected = 0;
    fdb_gen_channel(0, 12.0, 1.0, 0, 0, 0);
    for (int round = 0; round < 3; round++) begin
      search = '{window_n: 5 + 5 * round, ml_stages: round, bps_16: 1'(round != 0), triangular: 1'(round == 1)};
      cfg = make_cfg(round == 2 ? FORMAT_64QAM : FORMAT_16QAM, 32, 1);
      set_ramp(round == 1 ? -1.0 / 65536.0 : 1.0 / 65536.0, 10, 0.001);
      set_bound(cfg);
      relock_at($urandom_range(0, FRAME_LEN - 1), cfg);
      run_blocks(BLOCKS_PER_FRAME + 100);
    end
  endtask

  // Short accuracy and slip measurement at 1 dB above the AWGN threshold of BER 2e-2, so a
  // bit error ratio above 2e-2 means more than 1 dB of penalty. DP-64QAM has two 100 kHz
  // lasers at 42.67 GBd and DP-16QAM a linewidth-symbol-time product of 1e-4.
  task automatic measure(input int format, input real snr_db, input real linewidth_product,
                         input int symbols);
    frame_cfg_t cfg;
    real energy;
    real noise_rms;
    real ber;
    energy = format == FORMAT_64QAM ? 2.0 * 21.0 * 112.0 * 112.0 : 2.0 * 5.0 * 229.0 * 229.0;
    noise_rms = $sqrt(energy / (2.0 * (10.0 ** (snr_db / 10.0))));
    fdb_gen_channel(0, noise_rms, 1.0, 0, 0, 0);
    fdb_gen_phase(0.1, 0.0, $sqrt(TWO_PI * linewidth_product) / TWO_PI);
    injected_freq = 0.0;
    search = '{window_n: 15, ml_stages: 2, bps_16: 1'b1, triangular: 1'b0};
    cfg = make_cfg(format, 32, 1);
    set_bound(cfg);
    measure_format = format;
    measure_spacing = 32;
    measure_bits = 0;
    measure_errors = 0;
    relock_at($urandom_range(0, FRAME_LEN - 1), cfg);
    measure_on = 1'b1;
    run_blocks(symbols / LANES + steady_needed + CPR_LOOKAHEAD_BLOCKS);
    measure_on = 1'b0;
    ber = real'(measure_errors) / real'(measure_bits);
    $display("tb_carrier: format %0d at %.2f dB, %0d bits, bit error ratio %e (bound 2e-2)", format,
             snr_db, measure_bits, ber);
    check(measure_bits > 0 && ber <= 0.02, $sformatf("format %0d: bit error ratio %e above 2e-2", format, ber));
  endtask

  task automatic test_targets();
    phase_check_on = 1'b0;
    idle_percent = 5;
    run_longest = 0;
    runs_over_pilot = 0;
    measure(FORMAT_64QAM, 18.43 + 1.0, 2.0 * 100.0e3 / 42.67e9, 1 << 17);
    measure(FORMAT_16QAM, 12.71 + 1.0, 1.0e-4, 1 << 17);
    $display("tb_carrier: longest quarter-turn run %0d symbols, %0d runs over a pilot", run_longest,
             runs_over_pilot);
    check(run_longest <= 32 && runs_over_pilot == 0, "a quarter-turn run outlasts one pilot interval");
  endtask

  // Blind mode in QPSK, 16QAM and 64QAM with a phase ramp and phase noise, the quadrant set at
  // every header. The phase is checked only after the first header of a lock interval, because
  // before it the quadrant is that of the first symbol. A quarter-turn step between headers is
  // invisible to the search on a square grid, so the output stays turned from the step to the
  // next header and no slip is flagged. The last round goes back to pilot mode while unlocked.
  task automatic test_blind();
    frame_cfg_t cfg;
    int formats[3] = '{FORMAT_QPSK, FORMAT_16QAM, FORMAT_64QAM};
    int inside_before;
    blind_mode = 1'b1;
    slips_expected = 0;
    fdb_gen_channel(0, 12.0, 1.0, 0, 0, 0);
    for (int round = 0; round < 3; round++) begin
      search = '{window_n: 7 + 4 * round, ml_stages: round, bps_16: 1'(round != 0),
                 triangular: 1'(round == 1)};
      cfg = make_cfg(formats[round], 16 << round, round);
      set_ramp(round == 1 ? -1.0 / 65536.0 : 1.0 / 65536.0, 10, 0.00002);
      set_bound(cfg);
      // Without an ML stage and without pilots the offset is one of the test angles, so the
      // bound takes half an angle step more
      if (search.ml_stages == 0) phase_bound += 1.0 / (8.0 * (search.bps_16 ? 16.0 : 8.0));
      relock_at($urandom_range(0, FRAME_LEN - 1), cfg);
      run_blocks(BLOCKS_PER_FRAME + 100);
      // the blind advances add up to the injected ramp like the pilot pairs
      freq_report($sformatf("blind round %0d", round));
    end

    // Lock on the header symbol at index 0 itself, and with index 0 on the last lane of the
    // first locked block
    for (int round = 0; round < 2; round++) begin
      cfg = make_cfg(FORMAT_16QAM, 32, 1);
      set_bound(cfg);
      relock_at(round == 0 ? 0 : FRAME_LEN - LANES + 1, cfg);
      run_blocks(BLOCKS_PER_FRAME / 4 + CPR_LOOKAHEAD_BLOCKS);
    end

    phase_check_on = 1'b0;
    search = '{window_n: 10, ml_stages: 1, bps_16: 1'b1, triangular: 1'b0};
    fdb_gen_phase(0.03, 0.0, 0.0);
    injected_freq = 0.0;
    cfg = make_cfg(FORMAT_16QAM, 32, 1);
    relock_at(FRAME_LEN - 8 * LANES, cfg);
    run_blocks(2 * CPR_LOOKAHEAD_BLOCKS + 16);
    for (int round = 0; round < 2; round++) begin
      int step_index;
      step_index = 3000 + 6000 * round + int'($urandom_range(0, 999));
      fdb_gen_step(step_index, round == 0 ? 0.25 : -0.25);
      burst_low = step_index - WINDOW_N_MAX - 1;
      burst_high = FRAME_LEN;
      inside_before = burst_inside;
      burst_check_on = 1'b1;
      run_blocks(2 * BLOCKS_PER_FRAME + CPR_LOOKAHEAD_BLOCKS + 4);
      burst_check_on = 1'b0;
      check(burst_inside > inside_before + 2 * (FRAME_LEN - step_index) - 64, $sformatf(
            "step %0d: %0d symbols turned until the header", step_index, burst_inside - inside_before));
    end

    // Blind mode on and off in traffic, each commit landing at a frame start while locked, alone
    // and with a format change. The slip check is suspended across each change, so no slip flag
    // may come from it.
    fdb_gen_phase(0.03, 1.0 / 65536.0, 0.00002);
    injected_freq = 1.0 / 65536.0;
    for (int round = 0; round < 4; round++) begin
      search = '{window_n: 5 + 3 * round, ml_stages: round % 3, bps_16: 1'(round != 1),
                 triangular: 1'(round == 2)};
      blind_mode = 1'b0;
      cfg = make_cfg(round < 2 ? FORMAT_16QAM : FORMAT_QPSK, 32, round % 3);
      relock_at($urandom_range(0, FRAME_LEN - 1), cfg);
      run_blocks(BLOCKS_PER_FRAME / 2);
      blind_mode = 1'b1;
      commit_block(make_cfg(round % 2 == 0 ? FORMAT_16QAM : FORMAT_64QAM, 32, round % 3));
      run_blocks(BLOCKS_PER_FRAME + BLOCKS_PER_FRAME / 2);
      blind_mode = 1'b0;
      commit_block(make_cfg(FORMAT_16QAM, 32, round % 3));
      run_blocks(BLOCKS_PER_FRAME + CPR_LOOKAHEAD_BLOCKS + 4);
    end

    blind_mode = 1'b0;
    phase_check_on = 1'b1;
    search = '{window_n: 7, ml_stages: 1, bps_16: 1'b1, triangular: 1'b0};
    cfg = make_cfg(FORMAT_64QAM, 32, 1);
    set_ramp(1.0 / 65536.0, 10, 0.00002);
    set_bound(cfg);
    relock_at($urandom_range(0, FRAME_LEN - 1), cfg);
    run_blocks(BLOCKS_PER_FRAME / 2 + 100);
  endtask

  initial begin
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
    slips_seen = 0;
    slips_seen_pol = '{0, 0};
    show_slips = $test$plusargs("show_slips");
    burst_check_on = 1'b0;
    measure_on = 1'b0;
    run_fill = '{0, 0};
    run_length = '{0, 0};
    run_pilot = '{1'b0, 1'b0};
    phase_check_on = 1'b1;
    burst_inside = 0;
    burst_outside = 0;
    blind_mode = 1'b0;
    anchored_now = 1'b0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("report=%d", report_limit));
    void'($value$plusargs("latency_block=%d", latency_block));
    void'($value$plusargs("latency_freq=%d", latency_freq));
    void'($value$plusargs("latency_error=%d", latency_error));
    void'($value$plusargs("frame_starts=%d", frame_starts));
    only = "base";
    void'($value$plusargs("only=%s", only));
    slips_expected = -1;
    process::self().srandom(seed);
    if (fdb_init(LANES) != 0) $fatal(1, "model does not take LANES = %0d", LANES);
    fdb_gen_init(LANES, seed);
    fdb_gen_channel(0, 25.0, 1.0, 0, 0, 0);
    search = '{window_n: 7, ml_stages: 1, bps_16: 1'b1, triangular: 1'b0};
    rst_n = 1'b0;
    fs_cpr_valid = 1'b0;
    next_seq = '0;
    ctrl_cpr_frame_cfg = make_cfg(FORMAT_QPSK, 16, 0);
    repeat (3) @(negedge clk);
    apply_reset(2);

    case (only)
      "base": test_base();
      "sweep": test_sweep();
      "edges": test_edges();
      "slip": test_slip(1'b0);
      "slip_ml": test_slip(1'b1);
      "dr11": test_dr11();
      "wiener": test_wiener();
      "targets": test_targets();
      "blind": test_blind();
      default: check(0, $sformatf("unknown test %s", only));
    endcase
    lock_now = 1'b0;
    run_blocks(CPR_LOOKAHEAD_BLOCKS + 2);
    drain();

    if (phase_check_on)
      check(phase_checks > 100, $sformatf("only %0d blocks had their phase checked", phase_checks));
    check(slips_seen == slips_expected || slips_expected < 0, $sformatf(
          "%0d slip flags, expected %0d", slips_seen, slips_expected));
    check(fdb_model_errors() == 0, $sformatf("model reported %0d errors", fdb_model_errors()));
    $display(
        "tb_carrier: LANES %0d seed %0d, %0d blocks, %0d decision errors, %0d frequency errors",
        LANES, seed, blocks_checked, errors_checked, freqs_checked);
    $display("tb_carrier: %0d phase checks, worst residual %f turns, bound %f", phase_checks,
             worst_residual, phase_bound);
    $display("tb_carrier: %0d slip flags, %0d turned symbols inside and %0d outside the burst windows",
             slips_seen, burst_inside, burst_outside);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_carrier failed");
    $finish;
  end

endmodule
