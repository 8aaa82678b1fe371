// Behavioural model of the ASAP7 fakeregfile_128x64 macro
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 6:0] waddr_in,
    input  logic [ 6:0] raddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  fd_macro_regfile_model #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_model (
      .rclk     (rclk),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .ren_in   (ren_in),
      .waddr_in (waddr_in),
      .raddr_in (raddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rdata_out(rdata_out)
  );

endmodule
