// APB4 slave. Read data, the ready and the error response are registered in
// the cycle before the access phase, so every output is a flop. A write acts
// at the end of its access phase. A read of the capture RAM holds the access
// phase with wait states until the performance monitor returns its word.
module fd_ctrl_apb
  import fd_ctrl_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      apb_psel,
    input  logic      apb_penable,
    input  logic      apb_pwrite,
    /* verilator lint_off UNUSED */
    // Bits 1:0 of the byte address are ignored, so every access is word aligned.
    input  reg_addr_t apb_paddr,
    /* verilator lint_on UNUSED */
    input  reg_word_t apb_pwdata,
    input  reg_strb_t apb_pstrb,
    output logic      apb_pready,
    output reg_word_t apb_prdata,
    output logic      apb_pslverr,
    input  reg_word_t regs_apb_read_data,
    input  logic      regs_apb_read_error,
    input  logic      regs_apb_write_error,
    input  logic      regs_apb_read_wait,
    input  logic      pm_apb_data_valid,
    input  reg_word_t pm_apb_data,
    output logic      apb_pm_read,
    output logic      apb_regs_write,
    output reg_addr_t apb_regs_addr,
    output reg_word_t apb_regs_wdata,
    output reg_strb_t apb_regs_wstrb
);

  // Response registers
  logic pready_q;
  logic access_complete;
  logic access_d;
  logic transfer_error;
  reg_word_t prdata_d;
  reg_word_t prdata_q;
  logic pslverr_q;
  logic wait_pending_q;
  logic pready_d;
  logic pslverr_d;

  // APB phases
  assign access_complete = apb_psel & apb_penable & pready_q;

  // The next cycle completes an access. Normally this is the setup phase, but
  // an access phase that starts straight out of rst_n gets one wait state here.
  assign access_d = apb_psel & ~access_complete;

  assign transfer_error = apb_pwrite ? regs_apb_write_error : regs_apb_read_error;

  // A waited read asks the monitor once, in its setup phase
  assign apb_pm_read = access_d & ~apb_pwrite & regs_apb_read_wait & ~regs_apb_read_error
                       & ~wait_pending_q;

  always_comb begin
    if (wait_pending_q) begin
      prdata_d  = pm_apb_data_valid ? pm_apb_data : '0;
      pready_d  = pm_apb_data_valid;
      pslverr_d = 1'b0;
    end else if (apb_pm_read) begin
      prdata_d  = '0;
      pready_d  = 1'b0;
      pslverr_d = 1'b0;
    end else begin
      prdata_d  = (access_d & ~apb_pwrite & ~regs_apb_read_error) ? regs_apb_read_data : '0;
      pready_d  = access_d;
      pslverr_d = access_d & transfer_error;
    end
  end

  // Response register update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q <= 1'b0;
      prdata_q <= '0;
      pslverr_q <= 1'b0;
      wait_pending_q <= 1'b0;
    end else begin
      pready_q <= pready_d;
      prdata_q <= prdata_d;
      pslverr_q <= pslverr_d;
      wait_pending_q <= apb_pm_read | (wait_pending_q & ~pm_apb_data_valid);
    end
  end

  // APB outputs
  assign apb_pready = pready_q;
  assign apb_prdata = prdata_q;
  assign apb_pslverr = pslverr_q;

  // Register writes
  assign apb_regs_write = access_complete & apb_pwrite & ~regs_apb_write_error;
  assign apb_regs_addr = {apb_paddr[ADDR_W-1:2], 2'b00};
  assign apb_regs_wdata = apb_pwdata;
  assign apb_regs_wstrb = apb_pstrb;

endmodule
