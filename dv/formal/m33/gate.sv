// Deliberate test bug M33: the round and saturate function of fd_freq_lane with the drawn fault, > changed to >= (gate)
module cone
  import fd_pkg::*;
(
    input  logic signed [DATA_W + TRIG_W:0] sum,
    output comp_t                           result
);

  localparam int PRODUCT_W = DATA_W + TRIG_W;
  localparam int SUM_W = PRODUCT_W + 1;

  function automatic comp_t round_saturate(input logic signed [SUM_W-1:0] sum);
    localparam int ROUNDED_W = SUM_W - TRIG_FRAC;
    localparam logic signed [ROUNDED_W-1:0] MAX = ROUNDED_W'((1 <<< (DATA_W - 1)) - 1);
    localparam logic signed [ROUNDED_W-1:0] MIN = -ROUNDED_W'(1 <<< (DATA_W - 1));
    logic signed [SUM_W:0] biased;
    logic signed [ROUNDED_W-1:0] rounded;
    biased  = SUM_W'(sum) + (SUM_W + 1)'(1 <<< (TRIG_FRAC - 1));
    rounded = ROUNDED_W'(biased >>> TRIG_FRAC);
    if (rounded >= MAX) begin
      return MAX[DATA_W-1:0];
    end else if (rounded < MIN) begin
      return MIN[DATA_W-1:0];
    end
    return rounded[DATA_W-1:0];
  endfunction

  assign result = round_saturate(sum);

endmodule
