// Timing recovery. The clock tone of each block gives its sampling phase, a
// second-order loop follows it, and the loop's accumulator sets a cubic
// interpolator held for the block and, by whole symbols, the block boundary
// in the repacker. The repacker emits exactly SPB samples per valid output
// cycle, skipping when short and inserting on idle input cycles. Tap
// centering steps move the stream by one symbol between two output blocks.
module fd_timing
  import fd_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          cdc_tr_valid,
    input  sample_block_t cdc_tr_block,
    // Upstream units never drop, so the incoming drop flag is not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  block_tag_t    cdc_tr_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tone_fb_t      cdc_tr_tone,
    input  centroid_fb_t  eq_tr_centroid,
    input  tr_cfg_t       ctrl_tr_cfg,
    output logic          tr_eq_valid,
    output sample_block_t tr_eq_block,
    output block_tag_t    tr_eq_tag,
    output centre_shift_t tr_eq_centre,
    output tr_status_t    tr_ctrl_status
);

  // Local sizes
  localparam int HISTORY = 6;
  localparam int EXTENDED = SPB + HISTORY;
  localparam int OUTPUTS = SPB + 2;
  localparam int SLOT_W = 5;
  // Input to loop settings
  localparam int LOOP_LAT = 7;
  localparam int FARROW_LAT = 5;
  // Tones are averaged over about 128 symbols, and the loop gains scale with
  // the block size so that the loop bandwidth in symbols is the same at every size
  localparam int TONE_AVERAGE_SHIFT = (LANES >= 128) ? 0 : 7 - $clog2(LANES);

  // Configuration copy
  tr_cfg_t cfg_q;

  fd_cfg_copy #(
      .WIDTH($bits(tr_cfg_t))
  ) u_cfg_copy (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (cdc_tr_valid && cdc_tr_tag.commit),
      .load_index(1'b0),
      .active_cfg(ctrl_tr_cfg),
      .copy_cfg  (cfg_q)
  );

  // Input register and delay
  logic [LOOP_LAT:0] valid_q;
  logic [SEQ_W-1:0] seq_q;
  cplx_t [EXTENDED-1:0] delayed_x;
  cplx_t [EXTENDED-1:0] delayed_y;

  // Input register valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LOOP_LAT-1:0], cdc_tr_valid};
    end
  end

  // Input sequence number
  always_ff @(posedge clk) begin
    if (cdc_tr_valid) begin
      seq_q <= cdc_tr_tag.seq;
    end
  end

  // Input delay per polarization
  fd_tr_input_delay #(
      .STAGES (LOOP_LAT + 1),
      .HISTORY(HISTORY)
  ) u_delay_x (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (cdc_tr_valid),
      .in_samples (cdc_tr_block.x),
      .stage_valid(valid_q[LOOP_LAT-1:0]),
      .out_samples(delayed_x)
  );

  fd_tr_input_delay #(
      .STAGES (LOOP_LAT + 1),
      .HISTORY(HISTORY)
  ) u_delay_y (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (cdc_tr_valid),
      .in_samples (cdc_tr_block.y),
      .stage_valid(valid_q[LOOP_LAT-1:0]),
      .out_samples(delayed_y)
  );

  // Interpolator outputs
  logic farrow_valid;

  // Marked block, found again at the repacker by its block number rather
  // than by a flag chain through the whole pipeline. Blocks stay in order.
  logic [SEQ_W-1:0] in_count_q;
  logic [SEQ_W-1:0] append_count_q;
  logic marker_pending_q;
  logic [SEQ_W-1:0] marker_count_q;
  logic append_commit;

  assign append_commit = marker_pending_q && (marker_count_q == append_count_q);

  // Block numbering and marker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count_q       <= '0;
      append_count_q   <= '0;
      marker_pending_q <= 1'b0;
      marker_count_q   <= '0;
    end else begin
      if (cdc_tr_valid) begin
        in_count_q <= in_count_q + 1'b1;
      end
      if (farrow_valid) begin
        append_count_q <= append_count_q + 1'b1;
      end
      if (cdc_tr_valid && cdc_tr_tag.commit) begin
        marker_pending_q <= 1'b1;
        marker_count_q   <= in_count_q;
      end else if (farrow_valid && append_commit) begin
        marker_pending_q <= 1'b0;
      end
    end
  end

  // Tone phase
  logic phase_valid;
  logic [SEQ_W-1:0] phase_seq;
  logic [PHASE_W-1:0] phase;

  fd_tr_tone #(
      .AVERAGE_SHIFT(TONE_AVERAGE_SHIFT)
  ) u_tone (
      .clk        (clk),
      .rst_n      (rst_n),
      .cdc_tr_tone(cdc_tr_tone),
      .phase_valid(phase_valid),
      .phase_seq  (phase_seq),
      .phase      (phase)
  );

  // Timing loop
  logic loop_sample;
  logic [7:0] loop_mu;
  logic signed [1:0] loop_step;
  logic signed [1:0] loop_centre_step;
  logic signed [31:0] loop_clock_offset;
  logic drop_valid;
  logic [SLOT_W-1:0] drop_index;
  logic drop_flag;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic loop_valid;
  logic tone_check;
  logic [SEQ_W-1:0] tone_stored_seq;
  logic [SEQ_W-1:0] tone_expected_seq;
  logic centroid_check;
  logic [SEQ_W-1:0] centroid_stored_seq;
  logic [SEQ_W-1:0] centroid_expected_seq;
  logic [$clog2(3*SPB+1)-1:0] occupancy;
  logic marker_pending;
  logic centre_pending;
  /* verilator lint_on UNUSEDSIGNAL */

  fd_tr_loop #(
      .GAIN_SCALE(TONE_AVERAGE_SHIFT)
  ) u_loop (
      .clk                  (clk),
      .rst_n                (rst_n),
      .phase_valid          (phase_valid),
      .phase_seq            (phase_seq),
      .phase                (phase),
      .in_valid             (valid_q[0]),
      .in_seq               (seq_q),
      .in_cfg               (cfg_q),
      .eq_tr_centroid       (eq_tr_centroid),
      .drop_valid           (drop_valid),
      .drop_index           (drop_index),
      .drop_flag            (drop_flag),
      .out_valid            (loop_valid),
      .out_sample           (loop_sample),
      .out_mu               (loop_mu),
      .out_step             (loop_step),
      .out_centre_step      (loop_centre_step),
      .clock_offset         (loop_clock_offset),
      .tone_check           (tone_check),
      .tone_stored_seq      (tone_stored_seq),
      .tone_expected_seq    (tone_expected_seq),
      .centroid_check       (centroid_check),
      .centroid_stored_seq  (centroid_stored_seq),
      .centroid_expected_seq(centroid_expected_seq)
  );

  // Farrow interpolator
  cplx_t [OUTPUTS-1:0] farrow_x;
  cplx_t [OUTPUTS-1:0] farrow_y;

  fd_tr_farrow u_farrow (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[LOOP_LAT]),
      .in_x     (delayed_x),
      .in_y     (delayed_y),
      .in_sample(loop_sample),
      .in_mu    (loop_mu),
      .out_valid(farrow_valid),
      .out_x    (farrow_x),
      .out_y    (farrow_y)
  );

  // Block sideband alongside the interpolator
  logic [FARROW_LAT-1:0] side_valid_q;
  typedef logic signed [1:0] step_t;
  step_t [FARROW_LAT-1:0] side_step_q;
  step_t [FARROW_LAT-1:0] side_centre_step_q;

  // Side pipeline valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[FARROW_LAT-2:0], valid_q[LOOP_LAT]};
    end
  end

  // Side pipeline
  always_ff @(posedge clk) begin
    if (valid_q[LOOP_LAT]) begin
      side_step_q[0]        <= loop_step;
      side_centre_step_q[0] <= loop_centre_step;
    end
    for (int stage = 1; stage < FARROW_LAT; stage++) begin
      if (side_valid_q[stage-1]) begin
        side_step_q[stage]        <= side_step_q[stage-1];
        side_centre_step_q[stage] <= side_centre_step_q[stage-1];
      end
    end
  end

  // Sample repacker
  logic overflow;

  fd_tr_repacker u_repacker (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (farrow_valid),
      .in_x          (farrow_x),
      .in_y          (farrow_y),
      .in_step       (side_step_q[FARROW_LAT-1]),
      .in_centre_step(side_centre_step_q[FARROW_LAT-1]),
      .in_commit     (append_commit),
      .in_index      (append_count_q[SLOT_W-1:0]),
      .out_valid     (tr_eq_valid),
      .out_block     (tr_eq_block),
      .out_tag       (tr_eq_tag),
      .out_centre    (tr_eq_centre),
      .overflow      (overflow),
      .drop_valid    (drop_valid),
      .drop_index    (drop_index),
      .drop_flag     (drop_flag),
      .occupancy     (occupancy),
      .marker_pending(marker_pending),
      .centre_pending(centre_pending)
  );

  // Status outputs
  assign tr_ctrl_status.overflow     = overflow;
  assign tr_ctrl_status.clock_offset = loop_clock_offset;

endmodule
