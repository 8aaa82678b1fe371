// Interrupt status and level irq
module fd_ctrl_irq
  import fd_ctrl_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  irq_vec_t event_irq_set,
    input  irq_vec_t regs_irq_clear,
    input  irq_vec_t regs_irq_enable,
    output irq_vec_t irq_regs_status,
    output logic     irq
);

  // Status registers
  irq_vec_t status_q;
  irq_vec_t status_d;
  logic irq_q;

  // A set in the same cycle as a clear wins.
  assign status_d = (status_q & ~regs_irq_clear) | event_irq_set;

  // Status and irq update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      status_q <= status_d;
      irq_q <= |(status_q & regs_irq_enable);
    end
  end

  // Output assignments
  assign irq_regs_status = status_q;
  assign irq = irq_q;

endmodule
