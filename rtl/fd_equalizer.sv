// Adaptive 2x2 butterfly equalizer with 15 T/2-spaced taps per filter and one
// output per symbol. The taps adapt once per valid block from block gradients
// formed in one engine: CMA and RDE gradients come from the unit's own outputs
// and land DELAY_EQ_SHORT blocks later, and DD gradients are formed when
// carrier recovery returns a block's error and land DELAY_EQ_LONG blocks later
// if the mode stayed DD. A singularity guard on the outputs, or a reload
// command, reloads the Y row with the short delay. A tap centering step from
// timing recovery moves every tap by two places on the block it arrives with.
module fd_equalizer
  import fd_pkg::*;
  import fd_equalizer_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          tr_eq_valid,
    input  sample_block_t tr_eq_block,
    input  block_tag_t    tr_eq_tag,
    input  centre_shift_t tr_eq_centre,
    input  error_fb_t     cpr_eq_error,
    input  eq_cfg_t       ctrl_eq_cfg,
    output logic          eq_foe_valid,
    output symbol_block_t eq_foe_block,
    output block_tag_t    eq_foe_tag,
    output centroid_fb_t  eq_tr_centroid,
    output eq_status_t    eq_ctrl_status
);

  // Lane and error latencies
  localparam int LANE_LATENCY = 6;
  localparam int ERROR_LATENCY = 6;
  localparam int WINDOW_DELAY = LANE_LATENCY + ERROR_LATENCY;
  // Sideband delay
  localparam int SIDEBAND_DELAY = LANE_LATENCY + 1;

  // Local widths
  localparam int RED_BLOCK_W = $bits(red_block_t);
  localparam int GRAD_TAG_W = $bits(grad_tag_t);
  // Two samples beyond the window history, for the block after a repeated symbol
  localparam int HISTORY_KEPT = HISTORY + 2;
  localparam int SIGNED_MIRROR_W = MIRROR_W + 2;

  // Sideband and queue words
  typedef struct packed {
    block_tag_t tag;
    eq_mode_e mode;
    format_e format;
    logic guard_enable;
    logic [15:0] guard_threshold;
    logic [7:0] guard_blocks;
  } block_ctl_t;

  // Fields for later stages
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    eq_mode_e mode;
    logic center_enable;
  } stage_ctl_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic center_enable;
  } filter_ctl_t;

  typedef struct packed {
    logic dd;
    red_block_t samples;
  } delay_line_word_t;

  typedef struct packed {
    grad_tag_t  tag;
    red_block_t samples;
  } window_delay_word_t;

  // Error reduction
  function automatic err_t reduce_error(cplx_t error);
    logic signed [DATA_W:0] rounded_re;
    logic signed [DATA_W:0] rounded_im;
    err_t reduced;
    rounded_re = ((DATA_W + 1)'(error.re) + (DATA_W + 1)'(1 << (DD_SHIFT - 1))) >>> DD_SHIFT;
    rounded_im = ((DATA_W + 1)'(error.im) + (DATA_W + 1)'(1 << (DD_SHIFT - 1))) >>> DD_SHIFT;
    reduced.re = (rounded_re > (DATA_W + 1)'((1 << (ERR_W - 1)) - 1)) ?
        ERR_W'((1 << (ERR_W - 1)) - 1) : (rounded_re < -(DATA_W + 1)'(1 << (ERR_W - 1))) ?
        ERR_W'(-(1 << (ERR_W - 1))) : ERR_W'(rounded_re);
    reduced.im = (rounded_im > (DATA_W + 1)'((1 << (ERR_W - 1)) - 1)) ?
        ERR_W'((1 << (ERR_W - 1)) - 1) : (rounded_im < -(DATA_W + 1)'(1 << (ERR_W - 1))) ?
        ERR_W'(-(1 << (ERR_W - 1))) : ERR_W'(rounded_im);
    return reduced;
  endfunction

  // Block configuration
  eq_cfg_t block_cfg;
  logic in_marked;
  logic signed [1:0] centre_step;
  logic [BLOCK_AGE_W-1:0] centre_age;
  logic signed [1:0] last_centre_step;
  logic [BLOCK_AGE_W-1:0] dd_run;
  logic shift_x_row;
  logic [1:0][TAP_INDEX_W-1:0] read_main_tap;

  assign in_marked = tr_eq_valid && tr_eq_tag.commit;

  fd_eq_config u_config (
      .clk                 (clk),
      .rst_n               (rst_n),
      .in_valid            (tr_eq_valid),
      .in_marked           (in_marked),
      .in_centre_step      (centre_step),
      .in_active_cfg       (ctrl_eq_cfg),
      .in_main_tap         (read_main_tap),
      .out_cfg             (block_cfg),
      .out_centre_age      (centre_age),
      .out_last_centre_step(last_centre_step),
      .out_dd_run          (dd_run),
      .out_shift_x_row     (shift_x_row)
  );

  // Gradient queues
  logic guard_valid;
  logic [SHORT_ADDR_W-1:0] guard_slot;
  logic guard_trigger;
  centroid_fb_t centroid;
  logic [MIRROR_W-1:0] centroid_mirror;
  logic [1:0][TAP_INDEX_W-1:0] centroid_main_tap;
  logic gradient_valid;
  grad_tag_t gradient_tag;
  grad_set_t gradient;
  logic read_short_flag;
  logic read_short_rde;
  logic read_long_flag;
  logic read_reload;
  logic [MIRROR_W-1:0] read_mirror;
  grad_set_t short_read_gradient;
  grad_set_t long_read_gradient;
  logic [SEQ_W-1:0] newest_seq;

  fd_eq_queues u_queues (
      .clk                 (clk),
      .rst_n               (rst_n),
      .in_valid            (tr_eq_valid),
      .in_seq              (tr_eq_tag.seq),
      .in_reload           (in_marked && block_cfg.y_reload),
      .in_guard_valid      (guard_valid),
      .in_guard_slot       (guard_slot),
      .in_guard_trigger    (guard_trigger),
      .in_centroid_valid   (centroid.valid),
      .in_centroid_slot    (centroid.seq[SHORT_ADDR_W-1:0]),
      .in_centroid_mirror  (centroid_mirror),
      .in_centroid_main_tap(centroid_main_tap),
      .in_gradient_valid   (gradient_valid),
      .in_gradient_tag     (gradient_tag),
      .in_gradient         (gradient),
      .out_short_flag      (read_short_flag),
      .out_short_rde       (read_short_rde),
      .out_long_flag       (read_long_flag),
      .out_reload          (read_reload),
      .out_mirror          (read_mirror),
      .out_main_tap        (read_main_tap),
      .out_short_gradient  (short_read_gradient),
      .out_long_gradient   (long_read_gradient),
      .out_newest_seq      (newest_seq)
  );

  // A reload found before a centering step moves with the X row
  logic signed [SIGNED_MIRROR_W-1:0] mirror_adjusted;

  assign mirror_adjusted = SIGNED_MIRROR_W'(read_mirror)
      + ((centre_age < BLOCK_AGE_W'(DELAY_EQ_SHORT)) ? SIGNED_MIRROR_W'(last_centre_step) * 4 : '0);

  // Input window and block controls
  cplx_t [HISTORY_KEPT-1:0] history_x_q;
  cplx_t [HISTORY_KEPT-1:0] history_y_q;
  window_block_t window_q1;
  block_ctl_t ctl_q1;
  logic valid_q1;
  logic center_enable_q1;
  logic tap_init_q1;
  logic row_exchange_q1;
  logic freeze_q1;
  logic signed [3:0] y_shift_q1;
  logic shift_x_row_q1;
  logic reload_q1;
  logic signed [SIGNED_MIRROR_W-1:0] mirror_q1;
  logic signed [1:0] centre_step_q1;
  logic [MU_W-1:0] mu_cma_q1;
  logic [MU_W-1:0] mu_rde_q1;
  logic [MU_W-1:0] mu_dd_q1;
  logic short_use_q1;
  logic short_rde_q1;
  logic long_use_q1;

  assign centre_step = tr_eq_centre.step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_x_q <= '0;
      history_y_q <= '0;
    end else if (tr_eq_valid) begin
      history_x_q <= tr_eq_block.x[SPB-1-:HISTORY_KEPT];
      history_y_q <= tr_eq_block.y[SPB-1-:HISTORY_KEPT];
    end
  end

  // The history is the stream before the block as it was before a centering step
  always_ff @(posedge clk) begin
    if (tr_eq_valid) begin
      if (centre_step == 2'sd1) begin
        window_q1.x <= {tr_eq_block.x, history_x_q[HISTORY-1:0]};
        window_q1.y <= {tr_eq_block.y, history_y_q[HISTORY-1:0]};
      end else if (centre_step == -2'sd1) begin
        window_q1.x <= {tr_eq_block.x, tr_eq_centre.x, history_x_q[HISTORY_KEPT-1:4]};
        window_q1.y <= {tr_eq_block.y, tr_eq_centre.y, history_y_q[HISTORY_KEPT-1:4]};
      end else begin
        window_q1.x <= {tr_eq_block.x, history_x_q[HISTORY_KEPT-1:2]};
        window_q1.y <= {tr_eq_block.y, history_y_q[HISTORY_KEPT-1:2]};
      end
      ctl_q1 <= '{
          tag: tr_eq_tag,
          mode: block_cfg.mode,
          format: block_cfg.format,
          guard_enable: block_cfg.guard_enable,
          guard_threshold: block_cfg.guard_threshold,
          guard_blocks: block_cfg.guard_blocks
      };
      center_enable_q1 <= block_cfg.center_enable;
      tap_init_q1 <= in_marked && block_cfg.tap_init;
      row_exchange_q1 <= in_marked && block_cfg.row_exchange;
      freeze_q1 <= block_cfg.freeze;
      y_shift_q1 <= in_marked ? block_cfg.y_shift : '0;
      shift_x_row_q1 <= shift_x_row;
      reload_q1 <= read_reload;
      mirror_q1 <= mirror_adjusted;
      centre_step_q1 <= centre_step;
      mu_cma_q1 <= block_cfg.mu_shift_cma;
      mu_rde_q1 <= block_cfg.mu_shift_rde;
      mu_dd_q1 <= block_cfg.mu_shift_dd;
      short_use_q1 <= read_short_flag && centre_age >= BLOCK_AGE_W'(DELAY_EQ_SHORT);
      short_rde_q1 <= read_short_rde;
      long_use_q1 <= read_long_flag && centre_age >= BLOCK_AGE_W'(DELAY_EQ_LONG)
          && dd_run >= BLOCK_AGE_W'(DELAY_EQ_LONG);
    end
  end

  // Reduced window
  window_block_t window_q2;
  red_block_t red_q2;
  stage_ctl_t ctl_q2;
  logic valid_q2;

  // Stage 2 window
  always_ff @(posedge clk) begin
    if (valid_q1) begin
      window_q2 <= window_q1;
      for (int i = 0; i < WINDOW; i++) begin
        red_q2.x[i] <= reduce_sample(window_q1.x[i]);
        red_q2.y[i] <= reduce_sample(window_q1.y[i]);
      end
      ctl_q2 <= '{seq: ctl_q1.tag.seq, mode: ctl_q1.mode, center_enable: center_enable_q1};
    end
  end

  // Filter input
  window_block_t window_q3;
  filter_ctl_t ctl_q3;
  logic valid_q3;

  // Stage 3 window
  always_ff @(posedge clk) begin
    if (valid_q2) begin
      window_q3 <= window_q2;
      ctl_q3 <= '{seq: ctl_q2.seq, center_enable: ctl_q2.center_enable};
    end
  end

  // Tap update
  coef_set_t coef;

  // At most one step is due on a block, so one scaler serves both queues.
  logic step_use;
  logic [MU_W-1:0] step_mu;
  grad_set_t step_gradient;

  assign step_use = short_use_q1 || long_use_q1;
  assign step_mu = long_use_q1 ? mu_dd_q1 : short_rde_q1 ? mu_rde_q1 : mu_cma_q1;
  assign step_gradient = long_use_q1 ? long_read_gradient : short_read_gradient;

  // Tap accumulators
  fd_eq_taps u_taps (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (valid_q1),
      .in_centre_step  (centre_step_q1),
      .in_tap_init     (tap_init_q1),
      .in_row_exchange (row_exchange_q1),
      .in_freeze       (freeze_q1),
      .in_y_shift      (y_shift_q1),
      .in_shift_x_row  (shift_x_row_q1),
      .in_reload       (reload_q1),
      .in_mirror       (mirror_q1),
      .in_step_use     (step_use),
      .in_step_mu      (step_mu),
      .in_step_gradient(step_gradient),
      .out_coef        (coef)
  );

  // Filter lane valid copies. Every group of eight lanes has its own flop,
  // one cycle ahead of the window, and every lane then copies it once per
  // tap, because each lane registers several thousand product bits on its
  // valid. The synthesis flow keeps every *_replica_q flop apart.
  localparam int GROUP_LANES = 8;
  localparam int GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;

  logic [GROUPS-1:0] lane_valid_replica_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_replica_q <= '0;
    end else begin
      lane_valid_replica_q <= {GROUPS{valid_q1}};
    end
  end

  // Filter lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    fd_eq_lane u_lane (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(lane_valid_replica_q[lane/GROUP_LANES]),
        .in_x    (window_q3.x[2*lane+:TAPS]),
        .in_y    (window_q3.y[2*lane+:TAPS]),
        .in_coef (coef),
        .out_x   (eq_foe_block.x[lane]),
        .out_y   (eq_foe_block.y[lane])
    );
  end

  // Output sideband RAM
  logic [LANE_LATENCY-1:0] out_valid_q;
  logic [WINDOW_DELAY_ADDR_W-1:0] cycle_q;
  block_ctl_t out_ctl;

  fd_ram_1r1w #(
      .WIDTH($bits(block_ctl_t)),
      .DEPTH(WINDOW_DELAY_DEPTH)
  ) u_sideband_delay (
      .clk         (clk),
      .write_enable(valid_q1),
      .write_addr  (cycle_q),
      .write_data  (ctl_q1),
      .read_enable (1'b1),
      .read_addr   (cycle_q - WINDOW_DELAY_ADDR_W'(SIDEBAND_DELAY)),
      .read_data   (out_ctl)
  );

  // Output assignments
  assign eq_foe_valid = out_valid_q[LANE_LATENCY-1];
  assign eq_foe_tag   = out_ctl.tag;

  // CMA and RDE errors
  err_block_t short_error;
  logic [ERROR_LATENCY-1:0] error_valid_q;
  logic [LANES-1:0][POWER_SQ_W-1:0] power_x;
  logic [LANES-1:0][POWER_SQ_W-1:0] power_y;
  ring_thresholds_t thresholds_x;
  ring_thresholds_t thresholds_y;

  // Output power and ring thresholds
  fd_eq_power u_power (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (eq_foe_valid),
      .in_seq          (eq_foe_tag.seq),
      .in_power_x      (power_x),
      .in_power_y      (power_y),
      .out_thresholds_x(thresholds_x),
      .out_thresholds_y(thresholds_y)
  );

  // Output errors
  for (genvar lane = 0; lane < LANES; lane++) begin : g_error
    fd_eq_error u_error_x (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid     (eq_foe_valid),
        .in_symbol    (eq_foe_block.x[lane]),
        .in_mode      (out_ctl.mode),
        .in_format    (out_ctl.format),
        .in_thresholds(thresholds_x),
        .out_power    (power_x[lane]),
        .out_error    (short_error.x[lane])
    );

    fd_eq_error u_error_y (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid     (eq_foe_valid),
        .in_symbol    (eq_foe_block.y[lane]),
        .in_mode      (out_ctl.mode),
        .in_format    (out_ctl.format),
        .in_thresholds(thresholds_y),
        .out_power    (power_y[lane]),
        .out_error    (short_error.y[lane])
    );
  end

  // Reduced window delay
  window_delay_word_t window_delay_write;
  window_delay_word_t window_delay_read;

  // Window delay word
  assign window_delay_write = '{
          tag: '{
              seq: ctl_q2.seq,
              apply: (ctl_q2.mode == EQ_CMA) || (ctl_q2.mode == EQ_RDE),
              rde: ctl_q2.mode == EQ_RDE,
              dd: 1'b0
          },
          samples: red_q2
      };

  fd_ram_1r1w #(
      .WIDTH(GRAD_TAG_W + RED_BLOCK_W),
      .DEPTH(WINDOW_DELAY_DEPTH)
  ) u_window_delay (
      .clk         (clk),
      .write_enable(valid_q2),
      .write_addr  (cycle_q),
      .write_data  (window_delay_write),
      .read_enable (1'b1),
      .read_addr   (cycle_q - WINDOW_DELAY_ADDR_W'(WINDOW_DELAY)),
      .read_data   (window_delay_read)
  );

  // DD input delay line
  delay_line_word_t delay_line_read;
  logic dd_valid_q;
  logic dd_current_q;
  logic [SEQ_W-1:0] dd_seq_q;
  err_block_t dd_error_q;
  logic [SEQ_W-1:0] error_distance;

  fd_ram_1r1w #(
      .WIDTH(1 + RED_BLOCK_W),
      .DEPTH(LONG_DEPTH)
  ) u_delay_line (
      .clk         (clk),
      .write_enable(valid_q2),
      .write_addr  (ctl_q2.seq[LONG_ADDR_W-1:0]),
      .write_data  ({ctl_q2.mode == EQ_DD, red_q2}),
      .read_enable (cpr_eq_error.valid),
      .read_addr   (cpr_eq_error.seq[LONG_ADDR_W-1:0]),
      .read_data   (delay_line_read)
  );

  // An error is current while every block since its own, including one
  // entering now, is DD
  assign error_distance = newest_seq - cpr_eq_error.seq;

  // DD error register
  always_ff @(posedge clk) begin
    if (cpr_eq_error.valid) begin
      dd_seq_q <= cpr_eq_error.seq;
      dd_current_q <= SEQ_W'(dd_run) >= error_distance;
      for (int lane = 0; lane < LANES; lane++) begin
        dd_error_q.x[lane] <= reduce_error(cpr_eq_error.error.x[lane]);
        dd_error_q.y[lane] <= reduce_error(cpr_eq_error.error.y[lane]);
      end
    end
  end

  // Engine input. The two paths never offer eligible blocks in one cycle,
  // because a block that leaves DD makes every earlier DD error stale before
  // its own errors reach the engine.
  logic short_eligible;
  logic long_eligible;
  logic engine_valid;
  grad_tag_t engine_tag;
  err_block_t engine_error;
  red_block_t engine_samples;

  assign short_eligible = error_valid_q[ERROR_LATENCY-1] && window_delay_read.tag.apply;
  assign long_eligible = dd_valid_q && delay_line_read.dd && dd_current_q;
  assign engine_valid = short_eligible || long_eligible;
  assign engine_tag = long_eligible ?
      '{seq: dd_seq_q, apply: 1'b1, rde: 1'b0, dd: 1'b1}
      : window_delay_read.tag;
  assign engine_error = long_eligible ? dd_error_q : short_error;
  assign engine_samples = long_eligible ? delay_line_read.samples : window_delay_read.samples;

  // Gradient engine
  fd_eq_gradient u_gradient (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (engine_valid),
      .in_tag      (engine_tag),
      .in_error    (engine_error),
      .in_samples  (engine_samples),
      .out_valid   (gradient_valid),
      .out_tag     (gradient_tag),
      .out_gradient(gradient)
  );

  // Tap centroids
  fd_eq_centroid u_centroid (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid_q3),
      .in_seq      (ctl_q3.seq),
      .in_enable   (ctl_q3.center_enable),
      .in_coef     (coef),
      .out_centroid(centroid),
      .out_mirror  (centroid_mirror),
      .out_main_tap(centroid_main_tap)
  );

  assign eq_tr_centroid = centroid;

  // Singularity guard
  fd_eq_guard u_guard (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (eq_foe_valid),
      .in_slot     (eq_foe_tag.seq[SHORT_ADDR_W-1:0]),
      .in_enable   (out_ctl.guard_enable),
      .in_threshold(out_ctl.guard_threshold),
      .in_blocks   (out_ctl.guard_blocks),
      .in_block    (eq_foe_block),
      .out_valid   (guard_valid),
      .out_slot    (guard_slot),
      .out_trigger (guard_trigger)
  );

  // Status registers
  logic status_singularity_q;
  logic signed [7:0] status_centroid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_singularity_q <= 1'b0;
      status_centroid_q <= '0;
    end else begin
      status_singularity_q <= guard_valid && guard_trigger;
      if (centroid.valid) begin
        status_centroid_q <= centroid.offset;
      end
    end
  end

  assign eq_ctrl_status = '{singularity: status_singularity_q, centroid: status_centroid_q};

  // Valid pipeline and counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
      out_valid_q <= '0;
      error_valid_q <= '0;
      dd_valid_q <= 1'b0;
      cycle_q <= '0;
    end else begin
      valid_q1 <= tr_eq_valid;
      valid_q2 <= valid_q1;
      valid_q3 <= valid_q2;
      out_valid_q <= {out_valid_q[LANE_LATENCY-2:0], valid_q3};
      error_valid_q <= {error_valid_q[ERROR_LATENCY-2:0], eq_foe_valid};
      dd_valid_q <= cpr_eq_error.valid;
      cycle_q <= cycle_q + 1'b1;
    end
  end

endmodule
