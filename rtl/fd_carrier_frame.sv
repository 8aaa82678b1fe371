// Frame bookkeeping of carrier recovery. Each input block is registered with
// the configuration copy of every lane's epoch, and waits MASK_LAT cycles for
// its header, group and pilot masks and known PRBS bits. The aligned block then
// gets its known lanes, the header anchors of blind lanes and the lane
// restarts and unchecked group ends where blind and pilot mode meet.
module fd_carrier_frame
  import fd_pkg::*;
  import fd_carrier_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    input  symbol_block_t                  in_block,
    input  block_tag_t                     in_tag,
    input  nco_tag_t                       in_nco,
    input  frame_tag_t                     in_frame,
    input  frame_cfg_t                     in_cfg,
    output logic                           out_valid,
    output symbol_block_t                  out_block,
    output block_tag_t                     out_tag,
    output nco_tag_t                       out_nco,
    output frame_tag_t                     out_frame,
    output logic          [LANES-1:0][1:0] out_format,
    output logic          [LANES-1:0][1:0] out_avg_m,
    output logic          [LANES-1:0]      out_blind,
    output lane_shape_t   [LANES-1:0]      out_shape,
    output logic          [LANES-1:0]      out_known,
    output known_bits_t   [LANES-1:0]      out_known_x,
    output known_bits_t   [LANES-1:0]      out_known_y,
    output logic          [LANES-1:0]      out_group_end,
    output logic          [LANES-1:0]      out_pilot,
    output logic          [LANES-1:0]      out_anchor,
    output logic          [LANES-1:0]      out_restart,
    output logic          [LANES-1:0]      out_unchecked,
    output logic                           out_refs_lock,
    output logic                           out_start,
    output pilot_refs_t                    out_pilots
);

  localparam int COPIES = 2;

  // Configuration copies
  frame_cfg_t [COPIES-1:0] copy_q;

  fd_cfg_copy #(
      .WIDTH ($bits(frame_cfg_t)),
      .COPIES(COPIES)
  ) u_cfg_copy (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (in_valid && in_tag.commit),
      .load_index(in_frame.cfg_epoch),
      .active_cfg(in_cfg),
      .copy_cfg  (copy_q)
  );

  // Input registers
  logic in_valid_q;
  symbol_block_t in_block_q;
  block_tag_t in_tag_q;
  nco_tag_t in_nco_q;
  frame_tag_t in_frame_q;

  // Input register valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= in_valid;
    end
  end

  // Input register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      in_block_q <= in_block;
      in_tag_q   <= in_tag;
      in_nco_q   <= in_nco;
      in_frame_q <= in_frame;
    end
  end

  // Per-lane and per-copy configuration
  logic [COPIES-1:0][SPACING_W-1:0] copy_spacing;
  logic [COPIES-1:0][PRBS_W-1:0] copy_seed_x;
  logic [COPIES-1:0][PRBS_W-1:0] copy_seed_y;
  logic [LANES-1:0][1:0] lane_format;
  logic [LANES-1:0][1:0] lane_avg_m;
  logic [LANES-1:0] lane_blind;
  lane_shape_t [LANES-1:0] lane_shape;

  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      copy_spacing[copy] = copy_q[copy].spacing;
      copy_seed_x[copy]  = copy_q[copy].seed_x;
      copy_seed_y[copy]  = copy_q[copy].seed_y;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      lane_format[lane] = copy_q[in_frame_q.epoch[lane]].format;
      lane_avg_m[lane] = copy_q[in_frame_q.epoch[lane]].avg_m;
      lane_blind[lane] = copy_q[in_frame_q.epoch[lane]].blind;
      lane_shape[lane] = '{
          window_n: copy_q[in_frame_q.epoch[lane]].window_n,
          triangular: copy_q[in_frame_q.epoch[lane]].triangular,
          bps_16: copy_q[in_frame_q.epoch[lane]].bps_16,
          stages:
          (
          copy_q[in_frame_q.epoch[lane]].ml_stages > 2'(ML_STAGES_MAX)
          ) ?
          2'(ML_STAGES_MAX)
          :
          copy_q[in_frame_q.epoch[lane]].ml_stages
      };
    end
  end

  // Masks and known bits
  logic mask_valid;
  logic prbs_x_valid;
  logic prbs_y_valid;
  logic [LANES-1:0] header;
  logic [LANES-1:0] group_end;
  logic [LANES-1:0] pilot;
  logic [LANES-1:0] bit_x_re;
  logic [LANES-1:0] bit_x_im;
  logic [LANES-1:0] bit_y_re;
  logic [LANES-1:0] bit_y_im;

  // Frame masks
  fd_frame_mask u_mask (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid_q),
      .in_index     (in_frame_q.index),
      .in_epoch     (in_frame_q.epoch),
      .in_spacing   (copy_spacing),
      .out_valid    (mask_valid),
      .out_header   (header),
      .out_group_end(group_end),
      .out_pilot    (pilot)
  );

  // Known symbol PRBS
  fd_prbs_lanes u_prbs_x (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid_q),
      .in_index  (in_frame_q.index),
      .in_epoch  (in_frame_q.epoch),
      .in_seed   (copy_seed_x),
      .out_valid (prbs_x_valid),
      .out_bit_re(bit_x_re),
      .out_bit_im(bit_x_im)
  );

  fd_prbs_lanes u_prbs_y (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid_q),
      .in_index  (in_frame_q.index),
      .in_epoch  (in_frame_q.epoch),
      .in_seed   (copy_seed_y),
      .out_valid (prbs_y_valid),
      .out_bit_re(bit_y_re),
      .out_bit_im(bit_y_im)
  );

  // Block alongside the masks
  typedef struct packed {
    symbol_block_t block;
    block_tag_t tag;
    nco_tag_t nco;
    frame_tag_t frame;
    logic [LANES-1:0][1:0] format;
    logic [LANES-1:0][1:0] avg_m;
    logic [LANES-1:0] blind;
    lane_shape_t [LANES-1:0] shape;
  } aligned_t;

  // Alignment with masks
  logic [MASK_LAT-1:0] align_valid_q;
  aligned_t align_q[MASK_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_valid_q <= '0;
    end else begin
      align_valid_q <= {align_valid_q[MASK_LAT-2:0], in_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      align_q[0] <= '{
          block: in_block_q,
          tag: in_tag_q,
          nco: in_nco_q,
          frame: in_frame_q,
          format: lane_format,
          avg_m: lane_avg_m,
          blind: lane_blind,
          shape: lane_shape
      };
    end
    for (int stage = 1; stage < MASK_LAT; stage++) begin
      if (align_valid_q[stage-1]) begin
        align_q[stage] <= align_q[stage-1];
      end
    end
  end

  // Locked block known lanes
  logic aligned_valid;
  aligned_t aligned;
  logic aligned_lock;
  logic [LANES-1:0] known;
  logic [LANES-1:0] known_group_end;
  logic [LANES-1:0] known_pilot;
  logic [LANES-1:0] header_anchor;
  known_bits_t [LANES-1:0] known_x;
  known_bits_t [LANES-1:0] known_y;

  // Aligned block
  assign aligned_valid = align_valid_q[MASK_LAT-1];
  assign aligned = align_q[MASK_LAT-1];
  assign aligned_lock = aligned.frame.lock;
  assign known = {LANES{aligned_lock}} & (header | pilot);

  // Blind lanes give no reference, and the first header symbol anchors the count.
  assign known_group_end = {LANES{aligned_lock}} & group_end & ~aligned.blind;
  assign known_pilot = {LANES{aligned_lock}} & pilot & ~aligned.blind;

  // Blind header anchors
  logic [LANES-1:0] frame_zero;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_anchor
    assign frame_zero[lane] = aligned.frame.index == INDEX_W'(-lane);
    assign header_anchor[lane] = aligned_lock && aligned.blind[lane] && frame_zero[lane];
  end

  // Blind bit changes. A lane in pilot mode after a blind lane starts a
  // reference interval, and the header references of its frame are not checked.
  logic last_blind_q;
  logic zero_restart_q;
  logic [LANES-1:0] restart;
  logic [LANES-1:0] zero_seen;
  logic [LANES-1:0] unchecked;
  logic zero_restart;
  logic refs_lock;

  always_comb begin
    logic seen;
    seen = 1'b0;
    zero_restart = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      restart[lane] = aligned_lock && !aligned.blind[lane]
          && ((lane == 0) ? last_blind_q : aligned.blind[(lane==0)?0 : lane-1]);
      seen = seen || frame_zero[lane];
      zero_seen[lane] = seen;
      zero_restart = zero_restart || (frame_zero[lane] && restart[lane]);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      unchecked[lane] = known_group_end[lane] && (zero_seen[lane] ? zero_restart : zero_restart_q);
    end
  end

  // Last lane mode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_blind_q   <= 1'b0;
      zero_restart_q <= 1'b0;
    end else if (aligned_valid) begin
      last_blind_q <= aligned_lock && aligned.blind[LANES-1];
      if (!aligned_lock) begin
        zero_restart_q <= 1'b0;
      end else if (|frame_zero) begin
        zero_restart_q <= zero_restart;
      end
    end
  end

  // A block of blind lanes ends a reference interval like an unlocked block.
  assign refs_lock = aligned_lock && !(&aligned.blind);

  // Known symbol pairs
  for (genvar lane = 0; lane < LANES; lane++) begin : g_known
    assign known_x[lane] = '{re: bit_x_re[lane], im: bit_x_im[lane]};
    assign known_y[lane] = '{re: bit_y_re[lane], im: bit_y_im[lane]};
  end

  // Lock interval start
  logic previous_lock_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_lock_q <= 1'b0;
    end else if (aligned_valid) begin
      previous_lock_q <= aligned_lock;
    end
  end

  // Output assignments
  assign out_valid = aligned_valid;
  assign out_block = aligned.block;
  assign out_tag = aligned.tag;
  assign out_nco = aligned.nco;
  assign out_frame = aligned.frame;
  assign out_format = aligned.format;
  assign out_avg_m = aligned.avg_m;
  assign out_blind = aligned.blind;
  assign out_shape = aligned.shape;
  assign out_known = known;
  assign out_known_x = known_x;
  assign out_known_y = known_y;
  assign out_group_end = known_group_end;
  assign out_pilot = known_pilot;
  assign out_anchor = header_anchor;
  assign out_restart = restart;
  assign out_unchecked = unchecked;
  assign out_refs_lock = refs_lock;
  assign out_start = aligned_lock && !previous_lock_q;
  assign out_pilots = '{
          pilot: pilot,
          x_re: bit_x_re,
          x_im: bit_x_im,
          y_re: bit_y_re,
          y_im: bit_y_im
      };

  /* verilator lint_off UNUSEDSIGNAL */
  // The mask and PRBS valids equal aligned_valid, so they are not used.
  logic unused_valids;
  assign unused_valids = mask_valid ^ prbs_x_valid ^ prbs_y_valid;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
