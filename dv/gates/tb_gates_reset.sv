// Reset check of the gate netlist in Icarus. Every flop starts at X, the
// inputs sit at their reset-time values, and after the pin reset is released
// every control output must be 0 or 1 on every cycle.
`timescale 1ns / 1ps
module tb_gates_reset;

  localparam int LANES = `FD_LANES;
  localparam int LANE_W = $clog2(LANES);
  localparam int RESET_CYCLES = 8;
  localparam int SETTLE_CYCLES = 4;
  localparam int CHECK_CYCLES = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;
  logic fec_valid;
  logic [LANES-1:0] fec_lane_mask;
  logic fec_frame_start;
  logic [LANE_W-1:0] fec_start_lane;
  logic fec_damaged;
  logic irq;

  always #1.5 clk = ~clk;

  // The wide inputs and outputs are sized by the netlist, so they are tied
  // off or left open here
  `FD_GATES_TOP u_netlist (
      .clk            (clk),
      .rst_n          (rst_n),
      .adc_valid      (1'b0),
      .adc_xi         ('0),
      .adc_xq         ('0),
      .adc_yi         ('0),
      .adc_yq         ('0),
      .apb_psel       (1'b0),
      .apb_penable    (1'b0),
      .apb_pwrite     (1'b0),
      .apb_paddr      (12'd0),
      .apb_pwdata     (32'd0),
      .apb_pstrb      (4'd0),
      .apb_pprot      (3'd0),
      .apb_pready     (apb_pready),
      .apb_prdata     (apb_prdata),
      .apb_pslverr    (apb_pslverr),
      .fec_valid      (fec_valid),
      .fec_llr        (),
      .fec_lane_mask  (fec_lane_mask),
      .fec_frame_start(fec_frame_start),
      .fec_start_lane (fec_start_lane),
      .fec_damaged    (fec_damaged),
      .irq            (irq)
  );

  // Control outputs in one vector
  wire [31+LANES+LANE_W+6:0] control = {
    apb_pready,
    apb_prdata,
    apb_pslverr,
    fec_valid,
    fec_lane_mask,
    fec_frame_start,
    fec_start_lane,
    fec_damaged,
    irq
  };

  int unknown_cycles = 0;

  initial begin
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    repeat (SETTLE_CYCLES) @(negedge clk);
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      if ($isunknown(control)) begin
        unknown_cycles++;
        if (unknown_cycles <= 5) begin
          $display("cycle %0d after reset: pready %b prdata %h pslverr %b irq %b", cycle,
                   apb_pready, apb_prdata, apb_pslverr, irq);
          $display("  fec_valid %b lane_mask %b frame_start %b start_lane %b damaged %b",
                   fec_valid, fec_lane_mask, fec_frame_start, fec_start_lane, fec_damaged);
        end
      end
      @(negedge clk);
    end
    if (unknown_cycles != 0) begin
      $display("gates reset: FAIL, control outputs unknown on %0d of %0d cycles", unknown_cycles,
               CHECK_CYCLES);
      $fatal(1);
    end
    $display("gates reset: pass, control outputs known on all %0d cycles after reset",
             CHECK_CYCLES);
    $finish;
  end

endmodule
