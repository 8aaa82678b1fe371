// Block sums of the squares and the I-Q product of one polarization's output
// samples, for the gain and projection loops.
module fd_fe_power_sums
  import fd_pkg::*;
#(
    localparam int SQUARE_W    = 2 * DATA_W,
    localparam int POWER_SUM_W = SQUARE_W + $clog2(SPB)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // Output samples
    input  logic                               out_valid,
    input  sample_vec_t                        out_samples,
    // Sums of re^2, im^2 and re*im
    output logic                               sum_valid,
    output logic        [2:0][POWER_SUM_W-1:0] sums
);

  // Output squares and correlation
  logic square_valid_q;
  logic [2:0][SPB-1:0][SQUARE_W-1:0] square_q;

  // Output square valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid_q <= 1'b0;
    end else begin
      square_valid_q <= out_valid;
    end
  end

  // Output squares
  always_ff @(posedge clk) begin
    if (out_valid) begin
      for (int n = 0; n < SPB; n++) begin
        square_q[0][n] <= SQUARE_W'(out_samples[n].re) * SQUARE_W'(out_samples[n].re);
        square_q[1][n] <= SQUARE_W'(out_samples[n].im) * SQUARE_W'(out_samples[n].im);
        square_q[2][n] <= SQUARE_W'(out_samples[n].re) * SQUARE_W'(out_samples[n].im);
      end
    end
  end

  // Power sum tree
  fd_adder_tree #(
      .COLUMNS(3),
      .N      (SPB),
      .IN_W   (SQUARE_W)
  ) u_power_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (square_valid_q),
      .in_data  (square_q),
      .out_valid(sum_valid),
      .out_sum  (sums)
  );

endmodule
