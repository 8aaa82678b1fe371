// Overlap-save frame of one polarization: the previous and the current block,
// widened to the FFT width.
module fd_cdc_overlap
  import fd_pkg::*;
#(
    parameter int FFT_W       = 16,
    parameter int INPUT_SHIFT = 3
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 in_valid,
    input  sample_vec_t                          in_samples,
    output logic        [2*SPB-1:0][2*FFT_W-1:0] out_frame
);

  typedef struct packed {
    logic signed [FFT_W-1:0] re;
    logic signed [FFT_W-1:0] im;
  } value_t;

  // Input scaling
  function automatic value_t widen(input cplx_t source);
    value_t value;
    value.re = FFT_W'(source.re) <<< INPUT_SHIFT;
    value.im = FFT_W'(source.im) <<< INPUT_SHIFT;
    return value;
  endfunction

  // Overlap history
  sample_vec_t history_q;
  value_t [2*SPB-1:0] frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (in_valid) begin
      history_q <= in_samples;
    end
  end

  // Previous and current block
  for (genvar index = 0; index < SPB; index++) begin : g_frame
    assign frame[index]     = widen(history_q[index]);
    assign frame[SPB+index] = widen(in_samples[index]);
  end

  assign out_frame = frame;

endmodule
