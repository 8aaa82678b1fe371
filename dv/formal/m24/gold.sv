// Deliberate test bug M24: the leading-one search of fd_demapper_noise with its default (gold)
module cone (
    input  logic [23:0] noise_q,
    output logic [4:0] position
);
  localparam int NOISE_W = 24;
  localparam int POSITION_W = $clog2(NOISE_W);
  logic [NOISE_W-1:0] clamped;
  assign clamped = (noise_q == '0) ? NOISE_W'(1) : noise_q;

  always_comb begin
    position = '0;
    for (int bit_index = 0; bit_index < NOISE_W; bit_index++) begin
      if (clamped[bit_index]) begin
        position = POSITION_W'(bit_index);
      end
    end
  end
endmodule
