// Output rounding of one polarization: the second half of the inverse FFT
// frame, rounded and saturated to the sample width.
module fd_cdc_output
  import fd_pkg::*;
#(
    parameter int FFT_W        = 16,
    parameter int OUTPUT_SHIFT = 3
) (
    input  logic                               clk,
    input  logic                               in_valid,
    input  logic        [SPB-1:0][2*FFT_W-1:0] in_frame,
    output sample_vec_t                        out_samples
);

  localparam int WIDE_W = FFT_W + 1;

  typedef struct packed {
    logic signed [FFT_W-1:0] re;
    logic signed [FFT_W-1:0] im;
  } value_t;

  value_t [SPB-1:0] frame;
  sample_vec_t samples_q;

  assign frame = in_frame;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int index = 0; index < SPB; index++) begin
        samples_q[index].re <= DATA_W'(fd_math_pkg::round_saturate(
            frame[index].re, WIDE_W, DATA_W, OUTPUT_SHIFT
        ));
        samples_q[index].im <= DATA_W'(fd_math_pkg::round_saturate(
            frame[index].im, WIDE_W, DATA_W, OUTPUT_SHIFT
        ));
      end
    end
  end

  assign out_samples = samples_q;

endmodule
