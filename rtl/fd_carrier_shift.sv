// Lane shift of a block stream by SHIFT lanes. The history is reset because
// lanes before the first block carry no symbol.
module fd_carrier_shift
  import fd_pkg::*;
#(
    parameter int WIDTH = 8,
    parameter int SHIFT = 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  logic [LANES-1:0][WIDTH-1:0] in_data,
    output logic                        out_valid,
    output logic [LANES-1:0][WIDTH-1:0] out_data
);

  localparam int EXT = LANES + SHIFT;

  // History and stream
  logic [SHIFT-1:0][WIDTH-1:0] history_q;
  logic [EXT-1:0][WIDTH-1:0] stream;

  // Index 0 is the oldest lane
  assign stream = {in_data, history_q};

  // Output valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      for (int lane = 0; lane < SHIFT; lane++) begin
        history_q[lane] <= '0;
      end
    end else begin
      out_valid <= in_valid;
      if (in_valid) begin
        history_q <= stream[EXT-1-:SHIFT];
      end
    end
  end

  // History and output registers
  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_data <= stream[LANES-1:0];
    end
  end

endmodule
