// Cover points of carrier recovery
module fd_carrier_cover_checker
  import fd_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                                in_valid,
    input logic                                in_lock,
    input format_e                             format,
    input logic        [       SPACING_W-1:0] spacing,
    input logic        [                 3:0] window_n,
    input logic        [                 1:0] ml_stages,
    input logic                                bps_16,
    input logic                                triangular,
    input logic                                blind,
    input logic                                front_valid,
    input logic        [           LANES-1:0] front_ref_mask,
    input logic        [LANES-1:0][PHASE_W-1:0] phase_x,
    input logic                                out_valid,
    input logic                                out_commit,
    input cpr_status_t                         status
);

  localparam int NEAR_BLOCKS = 16;
  localparam int SINCE_W = $clog2(NEAR_BLOCKS + 2);

  logic locked;
  logic [1:0] last_quarter_q;
  logic last_phase_seen_q;
  logic [SINCE_W-1:0] since_commit_q;
  logic [SINCE_W-1:0] since_slip_q;
  logic slip;

  assign locked = in_valid && in_lock;
  assign slip = status.slip_x || status.slip_y;

  // Phase of the last lane and distance between commits and slips
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_quarter_q <= '0;
      last_phase_seen_q <= 1'b0;
      since_commit_q <= '1;
      since_slip_q <= '1;
    end else begin
      if (front_valid) begin
        last_quarter_q <= phase_x[LANES-1][PHASE_W-1-:2];
        last_phase_seen_q <= 1'b1;
      end
      if (out_valid && out_commit) begin
        since_commit_q <= '0;
      end else if (out_valid && since_commit_q != '1) begin
        since_commit_q <= since_commit_q + 1'b1;
      end
      if (slip) begin
        since_slip_q <= '0;
      end else if (out_valid && since_slip_q != '1) begin
        since_slip_q <= since_slip_q + 1'b1;
      end
    end
  end

  // Formats, pilot spacing, window and stages in traffic
  c_format_qpsk : cover property (@(posedge clk) locked && format == FMT_QPSK);
  c_format_16qam : cover property (@(posedge clk) locked && format == FMT_16QAM);
  c_format_64qam : cover property (@(posedge clk) locked && format == FMT_64QAM);
  c_spacing_16 : cover property (@(posedge clk) locked && spacing == SPACING_W'(SPACING_MIN));
  c_spacing_128 : cover property (@(posedge clk) locked && spacing == SPACING_W'(SPACING_MAX));
  c_spacing_between :
  cover property (@(posedge clk) locked && spacing > SPACING_W'(SPACING_MIN)
                  && spacing < SPACING_W'(SPACING_MAX));
  c_window_0 : cover property (@(posedge clk) locked && window_n == 4'd0);
  c_window_15 : cover property (@(posedge clk) locked && window_n == 4'd15);
  c_ml_stages_0 : cover property (@(posedge clk) locked && ml_stages == 2'd0);
  c_ml_stages_1 : cover property (@(posedge clk) locked && ml_stages == 2'd1);
  c_ml_stages_2 : cover property (@(posedge clk) locked && ml_stages == 2'd2);
  c_angles_8 : cover property (@(posedge clk) locked && !bps_16);
  c_angles_16 : cover property (@(posedge clk) locked && bps_16);
  c_window_rectangular : cover property (@(posedge clk) locked && !triangular);
  c_window_triangular : cover property (@(posedge clk) locked && triangular);
  c_blind : cover property (@(posedge clk) locked && blind);

  // Reference positions in a block
  c_reference_first_lane : cover property (@(posedge clk) front_valid && front_ref_mask[0]);
  c_reference_last_lane : cover property (@(posedge clk) front_valid && front_ref_mask[LANES-1]);
  c_references_several : cover property (@(posedge clk) front_valid && $countones(front_ref_mask) > 1);

  // Phase across plus or minus half a turn from the last lane to the next lane 0
  c_phase_crosses_half_turn :
  cover property (@(posedge clk) front_valid && last_phase_seen_q
                  && ((last_quarter_q == 2'b01 && phase_x[0][PHASE_W-1-:2] == 2'b10)
                      || (last_quarter_q == 2'b10 && phase_x[0][PHASE_W-1-:2] == 2'b01)));

  // Slips and commits
  c_slip : cover property (@(posedge clk) slip);
  c_commit_near_slip :
  cover property (@(posedge clk) (out_valid && out_commit && since_slip_q < SINCE_W'(NEAR_BLOCKS))
                  || (slip && since_commit_q < SINCE_W'(NEAR_BLOCKS)));

endmodule

// Cover point binding
bind fd_carrier fd_carrier_cover_checker u_fd_carrier_cover_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (fs_cpr_valid),
    .in_lock       (fs_cpr_frame.lock),
    .format        (ctrl_cpr_frame_cfg.format),
    .spacing       (ctrl_cpr_frame_cfg.spacing),
    .window_n      (ctrl_cpr_frame_cfg.window_n),
    .ml_stages     (ctrl_cpr_frame_cfg.ml_stages),
    .bps_16        (ctrl_cpr_frame_cfg.bps_16),
    .triangular    (ctrl_cpr_frame_cfg.triangular),
    .blind         (ctrl_cpr_frame_cfg.blind),
    .front_valid   (side_valid_q[FRONT_STAGE]),
    .front_ref_mask(front_side.ref_mask),
    .phase_x       (phase_x),
    .out_valid     (cpr_dm_valid),
    .out_commit    (cpr_dm_tag.commit),
    .status        (cpr_ctrl_status)
);
