// Deliberate test bug M42: the window fill count of fd_framesync_window (gold), at
// the window lengths of LANES = 128, 16 and 8
module fill_cone #(
    parameter int WINDOW = 5
) (
    input  logic clk,
    input  logic rst_n,
    input  logic valid,
    output logic window_full
);
  localparam int FILL_W = $clog2(WINDOW);
  logic [FILL_W-1:0] fill_q;

  assign window_full = fill_q == FILL_W'(WINDOW - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (valid && !window_full) begin
      fill_q <= fill_q + 1'b1;
    end
  end
endmodule

module cone (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       valid,
    output logic [2:0] window_full
);
  fill_cone #(.WINDOW(2)) u_lanes_128 (.clk, .rst_n, .valid, .window_full(window_full[0]));
  fill_cone #(.WINDOW(5)) u_lanes_16 (.clk, .rst_n, .valid, .window_full(window_full[1]));
  fill_cone #(.WINDOW(9)) u_lanes_8 (.clk, .rst_n, .valid, .window_full(window_full[2]));
endmodule
