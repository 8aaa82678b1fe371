// Formal harness for fd_ctrl: free inputs, requester and unit assumptions
module fd_ctrl_formal
  import fd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    input fe_status_t fe_ctrl_status,
    input logic fe_ctrl_marked,
    input cdc_status_t cdc_ctrl_status,
    input tr_status_t tr_ctrl_status,
    input eq_status_t eq_ctrl_status,
    input foe_status_t foe_ctrl_status,
    input logic foe_ctrl_search_busy,
    input fs_status_t fs_ctrl_status,
    input cpr_status_t cpr_ctrl_status,
    input dm_status_t dm_ctrl_status,
    input logic [31:0] pm_ctrl_read_word,
    input logic pm_ctrl_read_hit,
    input logic pm_ctrl_read_only,
    input logic pm_ctrl_read_wait,
    input logic pm_ctrl_read_refused,
    input logic [31:0] pm_ctrl_data
);
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;
  logic irq, ctrl_soft_reset, ctrl_fe_commit, ctrl_cdc_prepare;
  fe_cfg_t ctrl_fe_cfg;
  cdc_cfg_t ctrl_cdc_cfg;
  tr_cfg_t ctrl_tr_cfg;
  eq_cfg_t ctrl_eq_cfg;
  foe_cfg_t ctrl_foe_cfg;
  fs_cfg_t ctrl_fs_cfg;
  frame_cfg_t ctrl_frame_cfg;
  logic ctrl_foe_copied;
  logic ctrl_pm_los, ctrl_pm_write, ctrl_pm_read;
  logic [11:0] ctrl_pm_addr;
  logic [31:0] ctrl_pm_wdata;
  logic [3:0] ctrl_pm_wstrb;
  logic pm_ctrl_data_valid;

  fd_ctrl dut (.*);

  // reset in the first cycle
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb if (first) assume (!rst_n);

  // requester rules
  logic open_q = 0, setup_q = 0, complete_q = 0, wait_q = 0, pwrite_q = 0;
  logic [11:0] paddr_q = 0;
  logic [31:0] pwdata_q = 0;
  logic [3:0] pstrb_q = 0;
  always_ff @(posedge clk) begin
    open_q <= rst_n & apb_psel & ~(apb_penable & apb_pready);
    setup_q <= rst_n & apb_psel & ~apb_penable;
    complete_q <= rst_n & apb_psel & apb_penable & apb_pready;
    wait_q <= apb_psel & apb_penable & ~apb_pready;
    pwrite_q <= apb_pwrite;
    paddr_q <= apb_paddr;
    pwdata_q <= apb_pwdata;
    pstrb_q <= apb_pstrb;
  end
  always_comb begin
    assume (!apb_penable || apb_psel);
    if (setup_q) assume (apb_psel && apb_penable);
    if (open_q) assume (apb_psel && apb_paddr == paddr_q && apb_pwrite == pwrite_q
                        && apb_pwdata == pwdata_q && apb_pstrb == pstrb_q);
    if (complete_q) assume (!apb_penable);
    if (wait_q) assume (apb_psel && apb_penable);
    if (!apb_pwrite) assume (apb_pstrb == 0);
  end

  // monitor rules: flags only on its own addresses, the RAM word three cycles after a request
  logic [2:0] pm_read_q = 0;
  always_ff @(posedge clk) pm_read_q <= rst_n ? {pm_read_q[1:0], ctrl_pm_read} : 3'b0;
  assign pm_ctrl_data_valid = pm_read_q[2];
  always_comb begin
    if (!pm_ctrl_read_hit) assume (!pm_ctrl_read_only && !pm_ctrl_read_wait && !pm_ctrl_read_refused);
    assume (!(pm_ctrl_read_wait && pm_ctrl_read_refused));
    if (pm_ctrl_read_wait || pm_ctrl_read_refused) assume (pm_ctrl_read_only);
    if (pm_ctrl_read_hit) assume (apb_paddr[11:10] == 2'b01);
  end

  // unit rules: marked only after fe_commit, done only after marked
  logic armed_q = 0, marked_q = 0;
  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_soft_reset) begin
      armed_q <= 0;
      marked_q <= 0;
    end else begin
      if (ctrl_fe_commit) armed_q <= 1;
      else if (fe_ctrl_marked) armed_q <= 0;
      if (fe_ctrl_marked) marked_q <= 1;
      else if (dm_ctrl_status.commit_done) marked_q <= 0;
    end
  end
  always_comb begin
    if (fe_ctrl_marked) assume (armed_q && !ctrl_fe_commit);
    if (dm_ctrl_status.commit_done) assume (marked_q && !fe_ctrl_marked);
    if (ctrl_soft_reset) assume (!fe_ctrl_marked && !dm_ctrl_status.commit_done);
  end
endmodule
