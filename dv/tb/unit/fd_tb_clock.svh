// Clock, reset, cycle count and watchdog of the unit testbenches
  logic clk;
  logic rst_n;
  longint cycle;
  longint watchdog_cycles = WATCHDOG_CYCLES;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) begin
      $display("watchdog: %0d cycles", cycle);
      $fatal(1);
    end
  end
