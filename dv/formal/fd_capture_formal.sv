// Formal harness for the capture RAM of fd_perfmon: free blocks, register
// writes, soft reset and loss of signal, and a requester that keeps the APB
// rule of one transfer at a time.
module fd_capture_formal
  import fd_pkg::*;
  import fd_perfmon_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 datapath_rst_n,
    input logic                 cpr_pm_valid,
    input symbol_block_t        cpr_pm_block,
    input block_tag_t           cpr_pm_tag,
    input frame_tag_t           cpr_pm_frame,
    input cpr_status_t          cpr_pm_status,
    input pilot_refs_t          cpr_pm_pilots,
    input foe_status_t          foe_pm_status,
    input cdc_status_t          cdc_pm_status,
    input logic          [31:0] foe_pm_integrator,
    input logic          [31:0] ctrl_pm_cdc_beta,
    input logic                 ctrl_pm_soft_reset,
    input logic                 ctrl_pm_los,
    input logic                 ctrl_pm_write,
    input pm_addr_t             ctrl_pm_addr,
    input pm_word_t             ctrl_pm_wdata,
    input pm_strb_t             ctrl_pm_wstrb,
    input logic                 ctrl_pm_read,
    input logic                 access
);

  localparam int READ_CYCLES = 4;

  pm_word_t pm_ctrl_read_word;
  logic pm_ctrl_read_hit;
  logic pm_ctrl_read_only;
  logic pm_ctrl_read_wait;
  logic pm_ctrl_read_refused;
  logic pm_ctrl_data_valid;
  pm_word_t pm_ctrl_data;

  fd_perfmon dut (.*);

  // Reset in the first cycle
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n && !datapath_rst_n);

  // Control's side: one transfer at a time, and a RAM read only for a data
  // read that the monitor asked to wait for. A read holds its address and
  // keeps every other transfer out until its data is back.
  logic [READ_CYCLES-1:0] reading_q;
  pm_addr_t read_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q   <= '0;
      read_addr_q <= '0;
    end else begin
      reading_q <= {reading_q[READ_CYCLES-2:0], ctrl_pm_read};
      if (ctrl_pm_read) begin
        read_addr_q <= ctrl_pm_addr;
      end
    end
  end

  always_comb begin
    if (ctrl_pm_read) assume (access && !ctrl_pm_write && pm_ctrl_read_wait);
    if (ctrl_pm_write) assume (access);
    if (reading_q != '0) assume (!ctrl_pm_read && !ctrl_pm_write && ctrl_pm_addr == read_addr_q);
  end

  // Capture state seen by a data read in its setup phase
  logic data_read;
  logic capture_busy;

  assign data_read = access && !ctrl_pm_write && ctrl_pm_addr == ADDR_CAPTURE_DATA;
  assign capture_busy = dut.u_capture.state_q != CAPTURE_IDLE;

  always_ff @(posedge clk) begin
    if (rst_n && !first_q) begin
      a_one_access : assert (!(dut.u_capture.write_block && dut.u_capture.read_q1));
      a_write_enabled : assert (!dut.u_capture.write_block || dut.u_capture.ram_enable);
      a_read_while_idle : assert (!dut.u_capture.read_q1 || !capture_busy);
      a_refused_in_capture : assert (!data_read || pm_ctrl_read_refused == capture_busy);
      a_no_wait_in_capture : assert (!data_read || !capture_busy || !pm_ctrl_read_wait);
      a_read_hit : assert (!data_read || (pm_ctrl_read_hit && pm_ctrl_read_only));
      a_data_only_when_read : assert (!pm_ctrl_data_valid || reading_q[2]);
      a_index_held : assert (!capture_busy || !pm_ctrl_data_valid);
    end
  end

endmodule
