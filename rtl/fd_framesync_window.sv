// Frame synchronizer window and block path. Reduced-precision copies of the
// last FS_WINDOW_BLOCKS blocks form the correlation window for the offset
// correlators, the full blocks wait in a RAM delay line, and the settings and
// flags of each block travel beside the correlators to the flywheel.
module fd_framesync_window
  import fd_pkg::*;
  import fd_framesync_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 foe_fs_valid,
    input  symbol_block_t                        foe_fs_block,
    input  block_tag_t                           foe_fs_tag,
    input  nco_tag_t                             foe_fs_nco,
    input  fs_cfg_t                              ctrl_fs_cfg,
    // Frame seeds only
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_cfg_t                           ctrl_fs_frame_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  frame_tag_t                           flywheel_frame,
    input  fs_status_t                           flywheel_status,
    output logic                                 offset_valid,
    output reduced_t      [CORRELATED_LANES-1:0] offset_window_x,
    output reduced_t      [CORRELATED_LANES-1:0] offset_window_y,
    output header_t                              offset_header_x,
    output header_t                              offset_header_y,
    output logic          [     THRESHOLD_W-1:0] offset_threshold,
    output logic                                 flywheel_valid,
    output flags_t                               flywheel_flags,
    output logic          [         COUNT_W-1:0] flywheel_lock_hits,
    output logic          [         COUNT_W-1:0] flywheel_unlock_misses,
    output logic                                 fs_cpr_valid,
    output symbol_block_t                        fs_cpr_block,
    output block_tag_t                           fs_cpr_tag,
    output nco_tag_t                             fs_cpr_nco,
    output frame_tag_t                           fs_cpr_frame,
    output fs_status_t                           fs_ctrl_status
);

  // Local sizes
  localparam int WINDOW = FS_WINDOW_BLOCKS;
  localparam int DELAY_DEPTH = 2 ** $clog2(WINDOW + 9);
  localparam int DELAY_ADDR_W = $clog2(DELAY_DEPTH);
  localparam int FILL_W = $clog2(WINDOW);

  // Stage counts
  localparam int STAGES = 9;
  localparam int READ_STAGES = 8;
  localparam int SETTINGS_STAGES = 5;
  localparam int FLAG_STAGES = 7;

  // Delay line types
  typedef logic [DELAY_ADDR_W-1:0] delay_addr_t;

  typedef struct packed {
    symbol_block_t block;
    block_tag_t tag;
    nco_tag_t nco;
  } delay_entry_t;

  // Flywheel counts
  typedef struct packed {
    logic [COUNT_W-1:0] lock_hits;
    logic [COUNT_W-1:0] unlock_misses;
  } counts_t;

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

  // Stage pipelines, index 1 holding what the first stage holds
  logic [STAGES:1] valid_q;
  logic [STAGES:1] stage_load;
  delay_addr_t [READ_STAGES:1] read_addr_q;
  settings_t [SETTINGS_STAGES:2] settings_stage_q;
  counts_t [FLAG_STAGES:SETTINGS_STAGES+1] counts_q;
  flags_t [FLAG_STAGES:2] flags_q;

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

  // Register reset values, and the references of the default seeds
  localparam loaded_t LOADED_RESET = '{
      settings: '{threshold: 8'h40, lock_hits: 4'd2, unlock_misses: 4'd3},
      header_x: header_bits(SEED_X_DEFAULT),
      header_y: header_bits(SEED_Y_DEFAULT)
  };

  fd_cfg_copy #(
      .WIDTH          ($bits(loaded_t)),
      .FOLLOW_IN_RESET(1'b0),
      .RESET_CFG      (LOADED_RESET)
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
      .read_enable (valid_q[READ_STAGES]),
      .read_addr   (read_addr_q[READ_STAGES]),
      .read_data   (read_entry)
  );

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      fs_cpr_valid <= 1'b0;
    end else begin
      valid_q[1] <= foe_fs_valid && window_full;
      for (int stage = 2; stage <= STAGES; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
      fs_cpr_valid <= valid_q[STAGES];
    end
  end

  // Each stage after the first loads when the stage before it holds a block
  assign stage_load = {valid_q[STAGES-1:1], foe_fs_valid};

  // Per-block side values
  always_ff @(posedge clk) begin
    if (stage_load[1]) begin
      read_addr_q[1] <= write_addr_q - delay_addr_t'(WINDOW - 1);
    end
    if (stage_load[2]) begin
      settings_stage_q[2] <= settings_q;
      flags_q[2] <= window_flags_q1[0];
    end
    if (stage_load[SETTINGS_STAGES+1]) begin
      counts_q[SETTINGS_STAGES+1].lock_hits <= settings_stage_q[SETTINGS_STAGES].lock_hits;
      counts_q[SETTINGS_STAGES+1].unlock_misses <= settings_stage_q[SETTINGS_STAGES].unlock_misses;
    end
    for (int stage = 2; stage <= READ_STAGES; stage++) begin
      if (stage_load[stage]) begin
        read_addr_q[stage] <= read_addr_q[stage-1];
      end
    end
    for (int stage = 3; stage <= SETTINGS_STAGES; stage++) begin
      if (stage_load[stage]) begin
        settings_stage_q[stage] <= settings_stage_q[stage-1];
      end
    end
    for (int stage = SETTINGS_STAGES + 2; stage <= FLAG_STAGES; stage++) begin
      if (stage_load[stage]) begin
        counts_q[stage] <= counts_q[stage-1];
      end
    end
    for (int stage = 3; stage <= FLAG_STAGES; stage++) begin
      if (stage_load[stage]) begin
        flags_q[stage] <= flags_q[stage-1];
      end
    end
  end

  // Correlator and flywheel inputs
  assign offset_valid = valid_q[1];
  assign offset_window_x = window_x_q1[CORRELATED_LANES-1:0];
  assign offset_window_y = window_y_q1[CORRELATED_LANES-1:0];
  assign offset_header_x = header_x_q;
  assign offset_header_y = header_y_q;
  assign offset_threshold = settings_stage_q[SETTINGS_STAGES].threshold;
  assign flywheel_valid = valid_q[FLAG_STAGES];
  assign flywheel_flags = flags_q[FLAG_STAGES];
  assign flywheel_lock_hits = counts_q[FLAG_STAGES].lock_hits;
  assign flywheel_unlock_misses = counts_q[FLAG_STAGES].unlock_misses;

  // Output registers
  always_ff @(posedge clk) begin
    if (valid_q[STAGES]) begin
      fs_cpr_block <= read_entry.block;
      fs_cpr_tag   <= read_entry.tag;
      fs_cpr_nco   <= read_entry.nco;
      fs_cpr_frame <= flywheel_frame;
    end
  end

  // Status register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_ctrl_status <= '0;
    end else if (valid_q[STAGES]) begin
      fs_ctrl_status <= flywheel_status;
    end else begin
      fs_ctrl_status.locked_event   <= 1'b0;
      fs_ctrl_status.unlocked_event <= 1'b0;
      fs_ctrl_status.header_found   <= 1'b0;
      fs_ctrl_status.same_header    <= 1'b0;
    end
  end

endmodule
