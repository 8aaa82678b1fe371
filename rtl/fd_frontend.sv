// Front end with per-tributary deskew, DC removal and gain, and
// per-polarization Gram-Schmidt orthogonalization, at one block per cycle and a
// fixed latency. The three corrections are slow loops that step once per valid
// block from the sums of an earlier block. The unit also numbers the blocks it
// accepts, marks the commit block and reports the raw input power.
module fd_frontend
  import fd_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          adc_fe_valid,
    input  adc_vec_t      adc_fe_xi,
    input  adc_vec_t      adc_fe_xq,
    input  adc_vec_t      adc_fe_yi,
    input  adc_vec_t      adc_fe_yq,
    input  fe_cfg_t       ctrl_fe_cfg,
    input  logic          ctrl_fe_commit,
    output logic          fe_cdc_valid,
    output sample_block_t fe_cdc_block,
    output block_tag_t    fe_cdc_tag,
    output fe_status_t    fe_ctrl_status,
    output logic          fe_ctrl_marked
);

  // Local sizes
  localparam int TRIBUTARIES = 4;
  localparam int LATENCY = 9;
  // Sequence number depth
  localparam int SEQ_STAGES = 5;
  localparam int DESKEW_W = 13;
  localparam int FREE_W = 14;
  localparam int DC_W = 21;
  localparam int GAIN_W = 16;
  localparam int RHO_W = 16;
  localparam int WARM_BLOCKS = 16;
  localparam int WARM_W = $clog2(WARM_BLOCKS + 1);
  localparam int SQUARE_W = 2 * ADC_W;
  localparam int POWER_N = TRIBUTARIES * SPB;
  localparam int POWER_SUM_W = SQUARE_W + $clog2(POWER_N);
  localparam int POWER_STAGES = ($clog2(POWER_N) + 1) / 2;
  // Power tree to output
  localparam int POWER_PAD = LATENCY - 2 - POWER_STAGES;

  // Settings type
  typedef struct packed {
    logic dc_enable;
    logic gain_enable;
    logic orth_enable;
    logic [3:0] gain_shift;
  } loop_cfg_t;

  // Commit arming and marking
  logic armed_q;
  logic accept_marked;

  assign accept_marked = adc_fe_valid && armed_q;

  // Commit arming
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= ctrl_fe_commit || (armed_q && !adc_fe_valid);
    end
  end

  // Configuration copy
  fe_cfg_t cfg_q;

  fd_cfg_copy #(
      .WIDTH($bits(fe_cfg_t))
  ) u_cfg_copy (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (accept_marked),
      .load_index(1'b0),
      .active_cfg(ctrl_fe_cfg),
      .copy_cfg  (cfg_q)
  );

  // Input register and counters
  logic [LATENCY-1:0] valid_q;
  logic [SEQ_STAGES-1:0][SEQ_W-1:0] seq_q;
  logic [SEQ_W-1:0] next_seq_q;
  logic [WARM_W-1:0] accepted_q;
  logic warm_q1;
  logic warm_q2;
  adc_vec_t [TRIBUTARIES-1:0] samples_q;
  loop_cfg_t cfg_q2;

  // Input register valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= '0;
      next_seq_q <= '0;
      accepted_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], adc_fe_valid};
      if (adc_fe_valid) begin
        next_seq_q <= next_seq_q + 1'b1;
        if (accepted_q != WARM_W'(WARM_BLOCKS)) begin
          accepted_q <= accepted_q + 1'b1;
        end
      end
    end
  end

  // Input register
  always_ff @(posedge clk) begin
    if (adc_fe_valid) begin
      samples_q[0] <= adc_fe_xi;
      samples_q[1] <= adc_fe_xq;
      samples_q[2] <= adc_fe_yi;
      samples_q[3] <= adc_fe_yq;
      seq_q[0]     <= next_seq_q;
      warm_q1      <= accepted_q == WARM_W'(WARM_BLOCKS);
    end
    if (valid_q[0]) begin
      warm_q2            <= warm_q1;
      cfg_q2.dc_enable   <= cfg_q.dc_enable;
      cfg_q2.gain_enable <= cfg_q.gain_enable;
      cfg_q2.orth_enable <= cfg_q.orth_enable;
      cfg_q2.gain_shift  <= cfg_q.gain_shift;
    end
    for (int stage = 1; stage < SEQ_STAGES; stage++) begin
      if (valid_q[stage-1]) begin
        seq_q[stage] <= seq_q[stage-1];
      end
    end
  end

  // Marker pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_ctrl_marked <= 1'b0;
    end else begin
      fe_ctrl_marked <= accept_marked;
    end
  end

  // Deskew filters
  // Only tributary 0 drives the pipeline valid. The others feed the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TRIBUTARIES-1:0] deskew_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TRIBUTARIES-1:0][SPB-1:0][DESKEW_W-1:0] deskew_samples;

  // Deskew per tributary
  for (genvar t = 0; t < TRIBUTARIES; t++) begin : g_deskew
    fd_fe_deskew u_deskew (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (valid_q[0]),
        .in_samples  (samples_q[t]),
        .in_skew_int (cfg_q.skew_int[t]),
        .in_skew_frac(cfg_q.skew_frac[t]),
        .out_valid   (deskew_valid[t]),
        .out_samples (deskew_samples[t])
    );
  end

  // Correction loops
  logic [TRIBUTARIES-1:0][DC_W-1:0] loop_dc;
  logic [TRIBUTARIES-1:0][GAIN_W-1:0] loop_gain;
  logic [1:0][RHO_W-1:0] loop_rho;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] free_valid;
  logic [1:0] correct_valid;
  logic loop_write_valid;
  logic loop_write_offset_valid;
  logic [SEQ_W-1:0] loop_read_stored_seq;
  logic loop_free_sum_check;
  logic [SEQ_W-1:0] loop_free_sum_seq;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TRIBUTARIES-1:0][SPB-1:0][FREE_W-1:0] free_samples;
  sample_vec_t [1:0] correct_samples;
  sample_block_t correct_block;

  // Corrected block
  assign correct_block.x = correct_samples[0];
  assign correct_block.y = correct_samples[1];

  // Correction loops
  fd_fe_loops u_loops (
      .clk               (clk),
      .rst_n             (rst_n),
      .read_valid        (adc_fe_valid),
      .read_addr         (next_seq_q[3:0]),
      .first_valid       (valid_q[0]),
      .first_dc_shift    (cfg_q.dc_shift),
      .first_orth_shift  (cfg_q.orth_shift),
      .first_power_target(cfg_q.power_target),
      .second_warm       (warm_q2),
      .second_dc_enable  (cfg_q2.dc_enable),
      .second_gain_enable(cfg_q2.gain_enable),
      .second_orth_enable(cfg_q2.orth_enable),
      .second_gain_shift (cfg_q2.gain_shift),
      .free_valid        (free_valid[0]),
      .free_seq          (seq_q[4]),
      .free_samples      (free_samples),
      .out_valid         (correct_valid[0]),
      .out_block         (correct_block),
      .dc                (loop_dc),
      .gain              (loop_gain),
      .rho               (loop_rho),
      .write_valid       (loop_write_valid),
      .write_offset_valid(loop_write_offset_valid),
      .read_stored_seq   (loop_read_stored_seq),
      .free_sum_check    (loop_free_sum_check),
      .free_sum_seq      (loop_free_sum_seq)
  );

  // Corrections per polarization
  for (genvar p = 0; p < 2; p++) begin : g_correct
    fd_fe_correct u_correct (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (deskew_valid[2*p]),
        .in_i       (deskew_samples[2*p]),
        .in_q       (deskew_samples[2*p+1]),
        .dc_i       (loop_dc[2*p]),
        .dc_q       (loop_dc[2*p+1]),
        .gain_i     (loop_gain[2*p]),
        .gain_q     (loop_gain[2*p+1]),
        .rho        (loop_rho[p]),
        .free_valid (free_valid[p]),
        .free_i     (free_samples[2*p]),
        .free_q     (free_samples[2*p+1]),
        .out_valid  (correct_valid[p]),
        .out_samples(correct_samples[p])
    );
  end

  // Raw input power
  logic [POWER_SUM_W-1:0] input_power;

  fd_fe_input_power #(
      .PAD(POWER_PAD)
  ) u_input_power (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (valid_q[0]),
      .in_samples (samples_q),
      .delay_valid(valid_q[POWER_STAGES+POWER_PAD:POWER_STAGES+2]),
      .power      (input_power)
  );

  // Output numbering and marker. Blocks leave in order after a fixed latency,
  // so the count of blocks entering the output register equals the input number
  // and the marked block is found by its number.
  logic [SEQ_W-1:0] out_count_q;
  logic marker_pending_q;
  logic [SEQ_W-1:0] marker_seq_q;
  logic marker_match;
  logic [SEQ_W-1:0] tag_seq_q;
  logic tag_commit_q;

  assign marker_match = marker_pending_q && (marker_seq_q == out_count_q);

  // Output numbering
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q      <= '0;
      marker_pending_q <= 1'b0;
      marker_seq_q     <= '0;
    end else begin
      if (valid_q[LATENCY-2]) begin
        out_count_q <= out_count_q + 1'b1;
      end
      if (accept_marked) begin
        marker_pending_q <= 1'b1;
        marker_seq_q     <= next_seq_q;
      end else if (valid_q[LATENCY-2] && marker_match) begin
        marker_pending_q <= 1'b0;
      end
    end
  end

  // Output sideband
  always_ff @(posedge clk) begin
    if (valid_q[LATENCY-2]) begin
      tag_seq_q    <= out_count_q;
      tag_commit_q <= marker_match;
    end
  end

  // Registered outputs
  assign fe_cdc_valid         = valid_q[LATENCY-1];
  assign fe_cdc_block         = correct_block;
  assign fe_cdc_tag.seq       = tag_seq_q;
  assign fe_cdc_tag.commit    = tag_commit_q;
  assign fe_cdc_tag.drop      = 1'b0;
  assign fe_ctrl_status.valid = valid_q[LATENCY-1];
  assign fe_ctrl_status.power = POWER_W'(input_power);

endmodule
