// Formal harness for the shared frame mask: no lane is both a header and a
// pilot symbol, so payload, pilots and header add up to the block.
module fd_frame_mask_formal
  import fd_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              in_valid,
    input logic [INDEX_W-1:0]                in_index,
    input logic [  LANES-1:0]                in_epoch,
    input logic [        1:0][SPACING_W-1:0] in_spacing
);

  logic out_valid;
  logic [LANES-1:0] out_header;
  logic [LANES-1:0] out_group_end;
  logic [LANES-1:0] out_pilot;

  fd_frame_mask dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_index     (in_index),
      .in_epoch     (in_epoch),
      .in_spacing   (in_spacing),
      .out_valid    (out_valid),
      .out_header   (out_header),
      .out_group_end(out_group_end),
      .out_pilot    (out_pilot)
  );

  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb begin
    if (first_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  always_ff @(posedge clk) begin
    if (!first_q) begin
      a_header_or_pilot : assert (!out_valid || (out_header & out_pilot) == '0);
    end
  end

endmodule
