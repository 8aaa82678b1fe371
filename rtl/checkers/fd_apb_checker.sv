// APB4 protocol checks on the control slave. Each property is one expression,
// so that the formal flow can take it as it stands.
module fd_apb_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic        apb_pready,
    input logic [31:0] apb_prdata,
    input logic        apb_pslverr,
    input logic        ctrl_pm_read,
    input logic        pm_read_refused
);

  // Low during rst_n, so the properties need no reset term of their own.
  logic checking_q;
  logic transfer_open_q;
  logic setup_q;
  logic complete_q;
  logic wait_q;
  logic pwrite_q;
  logic [11:0] paddr_q;
  logic [31:0] pwdata_q;
  logic [3:0] pstrb_q;
  logic capture_read_q;
  logic [1:0] request_age_q;
  logic refused_setup_q;

  // Assertion enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
      transfer_open_q <= 1'b0;
      setup_q <= 1'b0;
      complete_q <= 1'b0;
      wait_q <= 1'b0;
      pwrite_q <= 1'b0;
      paddr_q <= '0;
      pwdata_q <= '0;
      pstrb_q <= '0;
      capture_read_q <= 1'b0;
      request_age_q <= '0;
      refused_setup_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
      transfer_open_q <= apb_psel & ~(apb_penable & apb_pready);
      setup_q <= apb_psel & ~apb_penable;
      complete_q <= apb_psel & apb_penable & apb_pready;
      wait_q <= apb_psel & apb_penable & ~apb_pready;
      pwrite_q <= apb_pwrite;
      paddr_q <= apb_paddr;
      pwdata_q <= apb_pwdata;
      pstrb_q <= apb_pstrb;
      capture_read_q <= ctrl_pm_read | (capture_read_q & ~(apb_psel & apb_penable & apb_pready));
      refused_setup_q <= apb_psel & ~apb_penable & ~apb_pwrite & pm_read_refused;
      if (ctrl_pm_read) begin
        request_age_q <= '0;
      end else if (request_age_q != 2'd3) begin
        request_age_q <= request_age_q + 2'd1;
      end
    end
  end

  // Requester sequencing
  penable_needs_psel :
  assert property (@(posedge clk) !checking_q || !apb_penable || apb_psel);

  setup_then_access :
  assert property (@(posedge clk) !checking_q || !setup_q || (apb_psel && apb_penable));

  open_transfer_keeps_psel :
  assert property (@(posedge clk) !checking_q || !transfer_open_q || apb_psel);

  penable_held_in_wait :
  assert property (@(posedge clk) !checking_q || !wait_q || (apb_psel && apb_penable));

  penable_drops_after_completion :
  assert property (@(posedge clk) !checking_q || !complete_q || !apb_penable);

  // Stable request during access
  stable_through_access :
  assert property (@(posedge clk) !checking_q || !transfer_open_q
                   || (apb_paddr == paddr_q && apb_pwrite == pwrite_q
                       && apb_pwdata == pwdata_q && apb_pstrb == pstrb_q));

  // Completer responses
  pready_only_in_access :
  assert property (@(posedge clk) !apb_pready || (apb_psel && apb_penable));

  pslverr_needs_pready :
  assert property (@(posedge clk) !apb_pslverr || apb_pready);

  pready_low_in_reset :
  assert property (@(posedge clk) checking_q || !apb_pready);

  prdata_only_in_read_access :
  assert property (@(posedge clk) apb_prdata == '0 || (apb_pready && !apb_pwrite));

  // Only a capture RAM read waits after its setup phase, and it completes in the
  // fourth cycle after its request
  no_wait_after_setup :
  assert property (@(posedge clk) !checking_q || !setup_q || apb_pready || capture_read_q);

  one_wait_at_most :
  assert property (@(posedge clk) !checking_q || !wait_q || apb_pready || capture_read_q);

  three_waits_for_capture :
  assert property (@(posedge clk) !checking_q || !capture_read_q || request_age_q != 2'd3
                   || apb_pready);

  capture_read_only_in_setup :
  assert property (@(posedge clk) !checking_q || !ctrl_pm_read
                   || (apb_psel && !apb_pwrite && !capture_read_q));

  // A capture data read refused during a capture completes at once with an error and data 0
  refused_read_errors :
  assert property (@(posedge clk) !checking_q || !refused_setup_q
                   || (apb_pready && apb_pslverr && apb_prdata == '0));

  refused_read_skips_ram :
  assert property (@(posedge clk) !checking_q || !(ctrl_pm_read && pm_read_refused));

endmodule

// Checker binding
bind fd_ctrl fd_apb_checker u_apb_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .apb_psel       (apb_psel),
    .apb_penable    (apb_penable),
    .apb_pwrite     (apb_pwrite),
    .apb_paddr      (apb_paddr),
    .apb_pwdata     (apb_pwdata),
    .apb_pstrb      (apb_pstrb),
    .apb_pready     (apb_pready),
    .apb_prdata     (apb_prdata),
    .apb_pslverr    (apb_pslverr),
    .ctrl_pm_read   (ctrl_pm_read),
    .pm_read_refused(pm_ctrl_read_refused)
);
