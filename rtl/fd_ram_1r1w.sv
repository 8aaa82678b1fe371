// One-read one-write RAM wrapper. The behavioural array stands in for the
// PDK macro that synthesis picks for arrays over 4,096 bits.
module fd_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  // Write port
  always_ff @(posedge clk) begin
    if (write_enable) begin
      mem_q[write_addr] <= write_data;
    end
  end

  // Read port, old data on a same-address collision
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_data <= mem_q[read_addr];
    end
  end

endmodule
