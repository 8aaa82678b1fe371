// Frame synchronizer. Reduced-precision copies of the last FS_WINDOW_BLOCKS
// blocks form the correlation window, one correlator per lane offset tests
// every header start in the oldest block against both references, and the
// flywheel turns the hits into lock, frame index and epoch. The full blocks
// wait in a RAM delay line until their sideband is ready.
module fd_framesync
  import fd_pkg::*;
  import fd_framesync_pkg::*;
(
    input  logic          clk,
    // The synchronized reset also loads the settings and references as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          foe_fs_valid,
    input  symbol_block_t foe_fs_block,
    input  block_tag_t    foe_fs_tag,
    input  nco_tag_t      foe_fs_nco,
    input  fs_cfg_t       ctrl_fs_cfg,
    // Only the seeds of the frame configuration are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_cfg_t    ctrl_fs_frame_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          fs_cpr_valid,
    output symbol_block_t fs_cpr_block,
    output block_tag_t    fs_cpr_tag,
    output nco_tag_t      fs_cpr_nco,
    output frame_tag_t    fs_cpr_frame,
    output fs_status_t    fs_ctrl_status
);

  localparam int WINDOW = FS_WINDOW_BLOCKS;
  localparam int DELAY_DEPTH = 2 ** $clog2(WINDOW + 9);
  localparam int DELAY_ADDR_W = $clog2(DELAY_DEPTH);
  localparam int FILL_W = $clog2(WINDOW);

  typedef logic [DELAY_ADDR_W-1:0] delay_addr_t;

  typedef struct packed {
    symbol_block_t block;
    block_tag_t tag;
    nco_tag_t nco;
  } delay_entry_t;

  // Settings and references
  logic settings_load;
  settings_t settings_q;
  header_t header_x_q;
  header_t header_y_q;

  // Window
  logic [FILL_W-1:0] fill_q;
  logic window_full;
  reduced_t [WINDOW_LANES-1:0] window_x_s1;
  reduced_t [WINDOW_LANES-1:0] window_y_s1;
  flags_t [WINDOW-1:0] window_flags_s1;
  reduced_t [LANES-1:0] reduced_x;
  reduced_t [LANES-1:0] reduced_y;

  // Delay line
  delay_addr_t write_addr_q;
  delay_entry_t write_entry;
  delay_entry_t read_entry;

  // Pipeline, suffix is the cycle the value is used in
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;
  logic valid_s6;
  logic valid_s7;
  logic valid_s8;
  logic valid_s9;
  delay_addr_t read_addr_s1;
  delay_addr_t read_addr_s2;
  delay_addr_t read_addr_s3;
  delay_addr_t read_addr_s4;
  delay_addr_t read_addr_s5;
  delay_addr_t read_addr_s6;
  delay_addr_t read_addr_s7;
  delay_addr_t read_addr_s8;
  settings_t settings_s2;
  settings_t settings_s3;
  settings_t settings_s4;
  settings_t settings_s5;
  logic [COUNT_W-1:0] lock_hits_s6;
  logic [COUNT_W-1:0] lock_hits_s7;
  logic [COUNT_W-1:0] unlock_misses_s6;
  logic [COUNT_W-1:0] unlock_misses_s7;
  flags_t flags_s2;
  flags_t flags_s3;
  flags_t flags_s4;
  flags_t flags_s5;
  flags_t flags_s6;
  flags_t flags_s7;
  offset_result_t [LANES-1:0] result_s7;
  frame_tag_t frame_s9;
  fs_status_t status_s9;

  // Settings and references load on the marked block and throughout reset
  assign settings_load = !rst_n || (foe_fs_valid && foe_fs_tag.commit);

  always_ff @(posedge clk) begin
    if (settings_load) begin
      settings_q.threshold <= ctrl_fs_cfg.threshold;
      settings_q.lock_hits <= ctrl_fs_cfg.lock_hits;
      settings_q.unlock_misses <= ctrl_fs_cfg.unlock_misses;
      header_x_q <= header_bits(ctrl_fs_frame_cfg.seed_x);
      header_y_q <= header_bits(ctrl_fs_frame_cfg.seed_y);
    end
  end

  // Window fill after reset
  assign window_full = fill_q == FILL_W'(WINDOW - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (foe_fs_valid && !window_full) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  // Window shift, the oldest block at index 0
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      reduced_x[lane] = reduce(foe_fs_block.x[lane]);
      reduced_y[lane] = reduce(foe_fs_block.y[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (foe_fs_valid) begin
      window_x_s1 <= {reduced_x, window_x_s1[WINDOW_LANES-1:LANES]};
      window_y_s1 <= {reduced_y, window_y_s1[WINDOW_LANES-1:LANES]};
      window_flags_s1 <= {{foe_fs_tag.drop, foe_fs_tag.commit}, window_flags_s1[WINDOW-1:1]};
    end
  end

  // Delay line, written on arrival and read when the sideband is ready
  assign write_entry.block = foe_fs_block;
  assign write_entry.tag   = foe_fs_tag;
  assign write_entry.nco   = foe_fs_nco;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q <= '0;
    end else if (foe_fs_valid) begin
      write_addr_q <= write_addr_q + 1'b1;
    end
  end

  fd_ram_1r1w #(
      .WIDTH($bits(delay_entry_t)),
      .DEPTH(DELAY_DEPTH)
  ) u_delay (
      .clk         (clk),
      .write_enable(foe_fs_valid),
      .write_addr  (write_addr_q),
      .write_data  (write_entry),
      .read_enable (valid_s8),
      .read_addr   (read_addr_s8),
      .read_data   (read_entry)
  );

  // Valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
      valid_s8 <= 1'b0;
      valid_s9 <= 1'b0;
      fs_cpr_valid <= 1'b0;
    end else begin
      valid_s1 <= foe_fs_valid && window_full;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
      valid_s7 <= valid_s6;
      valid_s8 <= valid_s7;
      valid_s9 <= valid_s8;
      fs_cpr_valid <= valid_s9;
    end
  end

  // Per-block values that travel with the correlation
  always_ff @(posedge clk) begin
    if (foe_fs_valid) begin
      read_addr_s1 <= write_addr_q - delay_addr_t'(WINDOW - 1);
    end
    if (valid_s1) begin
      read_addr_s2 <= read_addr_s1;
      settings_s2 <= settings_q;
      flags_s2 <= window_flags_s1[0];
    end
    if (valid_s2) begin
      read_addr_s3 <= read_addr_s2;
      settings_s3 <= settings_s2;
      flags_s3 <= flags_s2;
    end
    if (valid_s3) begin
      read_addr_s4 <= read_addr_s3;
      settings_s4 <= settings_s3;
      flags_s4 <= flags_s3;
    end
    if (valid_s4) begin
      read_addr_s5 <= read_addr_s4;
      settings_s5 <= settings_s4;
      flags_s5 <= flags_s4;
    end
    if (valid_s5) begin
      read_addr_s6 <= read_addr_s5;
      lock_hits_s6 <= settings_s5.lock_hits;
      unlock_misses_s6 <= settings_s5.unlock_misses;
      flags_s6 <= flags_s5;
    end
    if (valid_s6) begin
      read_addr_s7 <= read_addr_s6;
      lock_hits_s7 <= lock_hits_s6;
      unlock_misses_s7 <= unlock_misses_s6;
      flags_s7 <= flags_s6;
    end
    if (valid_s7) begin
      read_addr_s8 <= read_addr_s7;
    end
  end

  // One correlator per lane offset
  for (genvar offset = 0; offset < LANES; offset++) begin : g_offset
    fd_framesync_offset u_offset (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_s1),
        .window_x (window_x_s1[offset+:HEADER_LEN]),
        .window_y (window_y_s1[offset+:HEADER_LEN]),
        .header_x (header_x_q),
        .header_y (header_y_q),
        .threshold(settings_s5.threshold),
        .result   (result_s7[offset])
    );
  end

  // Flywheel
  fd_framesync_flywheel u_flywheel (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (valid_s7),
      .in_result       (result_s7),
      .in_flags        (flags_s7),
      .in_lock_hits    (lock_hits_s7),
      .in_unlock_misses(unlock_misses_s7),
      .frame           (frame_s9),
      .status          (status_s9)
  );

  // Output registers
  always_ff @(posedge clk) begin
    if (valid_s9) begin
      fs_cpr_block <= read_entry.block;
      fs_cpr_tag   <= read_entry.tag;
      fs_cpr_nco   <= read_entry.nco;
      fs_cpr_frame <= frame_s9;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_ctrl_status <= '0;
    end else if (valid_s9) begin
      fs_ctrl_status <= status_s9;
    end else begin
      fs_ctrl_status.locked_event   <= 1'b0;
      fs_ctrl_status.unlocked_event <= 1'b0;
      fs_ctrl_status.header_found   <= 1'b0;
      fs_ctrl_status.same_header    <= 1'b0;
    end
  end

endmodule
