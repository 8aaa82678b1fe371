// Loss-of-signal detection on the front end's block power. LOS toggles after
// LOS_COUNT consecutive blocks that disagree with it, weak blocks setting it
// and strong ones clearing it. A long stretch without blocks counts as a weak
// block, so a stopped input also raises LOS.
module fd_ctrl_los
  import fd_pkg::*;
  import fd_ctrl_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  fe_status_t                       fe_los_status,
    input  logic       [LOS_THRESHOLD_W-1:0] regs_los_threshold,
    input  logic       [    LOS_COUNT_W-1:0] regs_los_count,
    output logic                             los_regs_los,
    output logic                             los_irq_set,
    output logic                             los_irq_clear
);

  // Idle and run counters
  logic [LOS_IDLE_W-1:0] idle_q;
  logic [LOS_IDLE_W-1:0] idle_d;
  logic idle_block;
  logic block;
  logic [POWER_W:0] power_limit;
  logic weak_block;
  logic [LOS_COUNT_W:0] run_plus;
  logic [LOS_COUNT_W-1:0] run_q;
  logic [LOS_COUNT_W-1:0] run_d;
  logic los_q;
  logic los_d;

  // Idle stretch
  assign idle_block = ~fe_los_status.valid & (idle_q == LOS_IDLE_W'(LOS_IDLE_CYCLES - 1));

  // Idle counter next state
  always_comb begin
    if (fe_los_status.valid | idle_block) begin
      idle_d = '0;
    end else begin
      idle_d = idle_q + 1'b1;
    end
  end

  // Run count
  assign block = fe_los_status.valid | idle_block;
  // The threshold is a mean square per ADC sample, and a block holds 8 * LANES samples.
  assign power_limit = (POWER_W + 1)'(regs_los_threshold) << LOS_SAMPLE_SHIFT;
  assign weak_block = ~fe_los_status.valid | ({1'b0, fe_los_status.power} < power_limit);
  assign run_plus = {1'b0, run_q} + 1'b1;

  // Run and LOS next state
  always_comb begin
    run_d = run_q;
    los_d = los_q;
    if (block) begin
      if (weak_block == los_q) begin
        run_d = '0;
      end else if (run_plus >= {1'b0, regs_los_count}) begin
        run_d = '0;
        los_d = ~los_q;
      end else begin
        run_d = run_plus[LOS_COUNT_W-1:0];
      end
    end
  end

  // LOS registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
      run_q  <= '0;
      los_q  <= 1'b1;
    end else begin
      idle_q <= idle_d;
      run_q  <= run_d;
      los_q  <= los_d;
    end
  end

  // Output assignments
  assign los_regs_los  = los_q;
  assign los_irq_set   = los_d & ~los_q;
  assign los_irq_clear = ~los_d & los_q;

endmodule
