// Fixed delay of CYCLES cycles, in flops up to eight cycles and in a RAM delay
// line beyond. The RAM is written every cycle and read one address ahead of the
// write, so a read never meets a write to the same address.
module fd_carrier_delay #(
    parameter int WIDTH  = 8,
    parameter int CYCLES = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  localparam int FLOP_LIMIT = 8;

  // Flop delay
  if (CYCLES <= FLOP_LIMIT) begin : g_flops
    logic [CYCLES-1:0][WIDTH-1:0] stage_q;

    always_ff @(posedge clk) begin
      stage_q[0] <= in_data;
      for (int stage = 1; stage < CYCLES; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end

    assign out_data = stage_q[CYCLES-1];

    // Flops need no reset
    logic unused_reset;
    assign unused_reset = rst_n;
  end else begin : g_ram
    localparam int ADDR_W = $clog2(CYCLES);

    // RAM delay line
    typedef logic [ADDR_W-1:0] addr_t;

    function automatic addr_t next_addr(addr_t address);
      return (address == addr_t'(CYCLES - 1)) ? '0 : address + addr_t'(1);
    endfunction

    addr_t write_addr_q;

    // Write address
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_addr_q <= '0;
      end else begin
        write_addr_q <= next_addr(write_addr_q);
      end
    end

    // Delay line RAM
    fd_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(CYCLES)
    ) u_line (
        .clk         (clk),
        .write_enable(1'b1),
        .write_addr  (write_addr_q),
        .write_data  (in_data),
        .read_enable (1'b1),
        .read_addr   (next_addr(write_addr_q)),
        .read_data   (out_data)
    );
  end

endmodule
