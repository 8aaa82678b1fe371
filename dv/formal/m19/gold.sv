// Deliberate test bug M19: the bit-length search of fd_tr_tone with its default (gold)
module cone (
    input  logic [7:0][31:0] component_in,
    output logic [7:0][15:0] reduced_out
);
  typedef logic signed [31:0] tone_value_t;
  typedef logic signed [15:0] reduced_t;
  tone_value_t [7:0] component;
  reduced_t [7:0] reduced;
  assign component = component_in;
  assign reduced_out = reduced;
  localparam int TONE_W = 32;
  localparam int COMPONENTS = 8;
  localparam int REDUCED_W = 16;
  localparam int LENGTH_W = $clog2(TONE_W + 1);
  logic [TONE_W-1:0] magnitude_or;
  logic [LENGTH_W-1:0] length;
  logic [LENGTH_W-1:0] shift;
  always_comb begin
    magnitude_or = '0;
    for (int c = 0; c < COMPONENTS; c++) begin
      magnitude_or = magnitude_or | (component[c] ^ {TONE_W{component[c][TONE_W-1]}});
    end
    length = '0;
    for (int bit_index = 0; bit_index < TONE_W; bit_index++) begin
      if (magnitude_or[bit_index]) begin
        length = LENGTH_W'(bit_index + 1);
      end
    end
    shift = (length > LENGTH_W'(REDUCED_W - 1)) ? length - LENGTH_W'(REDUCED_W - 1) : '0;
    for (int c = 0; c < COMPONENTS; c++) begin
      reduced[c] = REDUCED_W'(component[c] >>> shift);
    end
  end
endmodule
