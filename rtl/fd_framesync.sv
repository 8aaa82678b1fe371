// Frame synchronizer. Reduced-precision copies of the last FS_WINDOW_BLOCKS
// blocks form the correlation window, and one correlator per lane offset tests
// every header start in the oldest block against both references. The flywheel
// turns the hits into lock, frame index and epoch, while the full blocks wait
// in a RAM delay line until their sideband is ready.
module fd_framesync
  import fd_pkg::*;
  import fd_framesync_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          foe_fs_valid,
    input  symbol_block_t foe_fs_block,
    input  block_tag_t    foe_fs_tag,
    input  nco_tag_t      foe_fs_nco,
    input  fs_cfg_t       ctrl_fs_cfg,
    // Frame seeds only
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

  // Local sizes
  localparam int WINDOW = FS_WINDOW_BLOCKS;
  localparam int DELAY_DEPTH = 2 ** $clog2(WINDOW + 9);
  localparam int DELAY_ADDR_W = $clog2(DELAY_DEPTH);
  localparam int FILL_W = $clog2(WINDOW);

  // Delay line types
  typedef logic [DELAY_ADDR_W-1:0] delay_addr_t;

  typedef struct packed {
    symbol_block_t block;
    block_tag_t tag;
    nco_tag_t nco;
  } delay_entry_t;

  // Settings and references
  typedef struct packed {
    settings_t settings;
    header_t   header_x;
    header_t   header_y;
  } loaded_t;

  loaded_t loaded_d;
  loaded_t loaded_q;
  settings_t settings_q;
  header_t header_x_q;
  header_t header_y_q;

  // Correlation window
  logic [FILL_W-1:0] fill_q;
  logic window_full;
  reduced_t [WINDOW_LANES-1:0] window_x_q1;
  reduced_t [WINDOW_LANES-1:0] window_y_q1;
  flags_t [WINDOW-1:0] window_flags_q1;
  reduced_t [LANES-1:0] reduced_x;
  reduced_t [LANES-1:0] reduced_y;

  // Delay line
  delay_addr_t write_addr_q;
  delay_entry_t write_entry;
  delay_entry_t read_entry;

  // Stage registers
  logic valid_q1;
  logic valid_q2;
  logic valid_q3;
  logic valid_q4;
  logic valid_q5;
  logic valid_q6;
  logic valid_q7;
  logic valid_q8;
  logic valid_q9;
  delay_addr_t read_addr_q1;
  delay_addr_t read_addr_q2;
  delay_addr_t read_addr_q3;
  delay_addr_t read_addr_q4;
  delay_addr_t read_addr_q5;
  delay_addr_t read_addr_q6;
  delay_addr_t read_addr_q7;
  delay_addr_t read_addr_q8;
  settings_t settings_q2;
  settings_t settings_q3;
  settings_t settings_q4;
  settings_t settings_q5;
  logic [COUNT_W-1:0] lock_hits_q6;
  logic [COUNT_W-1:0] lock_hits_q7;
  logic [COUNT_W-1:0] unlock_misses_q6;
  logic [COUNT_W-1:0] unlock_misses_q7;
  flags_t flags_q2;
  flags_t flags_q3;
  flags_t flags_q4;
  flags_t flags_q5;
  flags_t flags_q6;
  flags_t flags_q7;
  offset_result_t [LANES-1:0] result_q7;
  frame_tag_t frame_q9;
  fs_status_t status_q9;

  // Settings and reference load
  assign loaded_d = '{
          settings: '{
              threshold: ctrl_fs_cfg.threshold,
              lock_hits: ctrl_fs_cfg.lock_hits,
              unlock_misses: ctrl_fs_cfg.unlock_misses
          },
          header_x: header_bits(ctrl_fs_frame_cfg.seed_x),
          header_y: header_bits(ctrl_fs_frame_cfg.seed_y)
      };

  fd_cfg_copy #(
      .WIDTH($bits(loaded_t))
  ) u_cfg_copy (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (foe_fs_valid && foe_fs_tag.commit),
      .load_index(1'b0),
      .active_cfg(loaded_d),
      .copy_cfg  (loaded_q)
  );

  assign settings_q  = loaded_q.settings;
  assign header_x_q  = loaded_q.header_x;
  assign header_y_q  = loaded_q.header_y;

  // Window fill after reset
  assign window_full = fill_q == FILL_W'(WINDOW - 1);

  // Window fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (foe_fs_valid && !window_full) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  // Window shift, oldest first
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      reduced_x[lane] = reduce(foe_fs_block.x[lane]);
      reduced_y[lane] = reduce(foe_fs_block.y[lane]);
    end
  end

  // Window registers
  always_ff @(posedge clk) begin
    if (foe_fs_valid) begin
      window_x_q1 <= {reduced_x, window_x_q1[WINDOW_LANES-1:LANES]};
      window_y_q1 <= {reduced_y, window_y_q1[WINDOW_LANES-1:LANES]};
      window_flags_q1 <= {{foe_fs_tag.drop, foe_fs_tag.commit}, window_flags_q1[WINDOW-1:1]};
    end
  end

  // Block delay line
  assign write_entry.block = foe_fs_block;
  assign write_entry.tag   = foe_fs_tag;
  assign write_entry.nco   = foe_fs_nco;

  // Delay line addresses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q <= '0;
    end else if (foe_fs_valid) begin
      write_addr_q <= write_addr_q + 1'b1;
    end
  end

  // Block delay line RAM
  fd_ram_1r1w #(
      .WIDTH($bits(delay_entry_t)),
      .DEPTH(DELAY_DEPTH)
  ) u_delay (
      .clk         (clk),
      .write_enable(foe_fs_valid),
      .write_addr  (write_addr_q),
      .write_data  (write_entry),
      .read_enable (valid_q8),
      .read_addr   (read_addr_q8),
      .read_data   (read_entry)
  );

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
      valid_q4 <= 1'b0;
      valid_q5 <= 1'b0;
      valid_q6 <= 1'b0;
      valid_q7 <= 1'b0;
      valid_q8 <= 1'b0;
      valid_q9 <= 1'b0;
      fs_cpr_valid <= 1'b0;
    end else begin
      valid_q1 <= foe_fs_valid && window_full;
      valid_q2 <= valid_q1;
      valid_q3 <= valid_q2;
      valid_q4 <= valid_q3;
      valid_q5 <= valid_q4;
      valid_q6 <= valid_q5;
      valid_q7 <= valid_q6;
      valid_q8 <= valid_q7;
      valid_q9 <= valid_q8;
      fs_cpr_valid <= valid_q9;
    end
  end

  // Per-block side values
  always_ff @(posedge clk) begin
    if (foe_fs_valid) begin
      read_addr_q1 <= write_addr_q - delay_addr_t'(WINDOW - 1);
    end
    if (valid_q1) begin
      read_addr_q2 <= read_addr_q1;
      settings_q2 <= settings_q;
      flags_q2 <= window_flags_q1[0];
    end
    if (valid_q2) begin
      read_addr_q3 <= read_addr_q2;
      settings_q3 <= settings_q2;
      flags_q3 <= flags_q2;
    end
    if (valid_q3) begin
      read_addr_q4 <= read_addr_q3;
      settings_q4 <= settings_q3;
      flags_q4 <= flags_q3;
    end
    if (valid_q4) begin
      read_addr_q5 <= read_addr_q4;
      settings_q5 <= settings_q4;
      flags_q5 <= flags_q4;
    end
    if (valid_q5) begin
      read_addr_q6 <= read_addr_q5;
      lock_hits_q6 <= settings_q5.lock_hits;
      unlock_misses_q6 <= settings_q5.unlock_misses;
      flags_q6 <= flags_q5;
    end
    if (valid_q6) begin
      read_addr_q7 <= read_addr_q6;
      lock_hits_q7 <= lock_hits_q6;
      unlock_misses_q7 <= unlock_misses_q6;
      flags_q7 <= flags_q6;
    end
    if (valid_q7) begin
      read_addr_q8 <= read_addr_q7;
    end
  end

  // One correlator per lane offset
  for (genvar offset = 0; offset < LANES; offset++) begin : g_offset
    fd_framesync_offset u_offset (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_q1),
        .window_x (window_x_q1[offset+:HEADER_LEN]),
        .window_y (window_y_q1[offset+:HEADER_LEN]),
        .header_x (header_x_q),
        .header_y (header_y_q),
        .threshold(settings_q5.threshold),
        .result   (result_q7[offset])
    );
  end

  // Frame flywheel
  fd_framesync_flywheel u_flywheel (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (valid_q7),
      .in_result       (result_q7),
      .in_flags        (flags_q7),
      .in_lock_hits    (lock_hits_q7),
      .in_unlock_misses(unlock_misses_q7),
      .frame           (frame_q9),
      .status          (status_q9)
  );

  // Output registers
  always_ff @(posedge clk) begin
    if (valid_q9) begin
      fs_cpr_block <= read_entry.block;
      fs_cpr_tag   <= read_entry.tag;
      fs_cpr_nco   <= read_entry.nco;
      fs_cpr_frame <= frame_q9;
    end
  end

  // Status register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_ctrl_status <= '0;
    end else if (valid_q9) begin
      fs_ctrl_status <= status_q9;
    end else begin
      fs_ctrl_status.locked_event   <= 1'b0;
      fs_ctrl_status.unlocked_event <= 1'b0;
      fs_ctrl_status.header_found   <= 1'b0;
      fs_ctrl_status.same_header    <= 1'b0;
    end
  end

endmodule
