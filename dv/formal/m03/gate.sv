// Equivalence of deliberate test bug M03: the same function with the drawn fault, > changed to >= (gate)
module cone import fd_pkg::*; import fd_equalizer_pkg::*; (input logic signed [GRAD_TERM_W + LANE_W-1:0] value, output logic signed [GRAD_W-1:0] result);
  localparam int SUM_W = GRAD_TERM_W + LANE_W;
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) << (LANE_W - 1);
  localparam logic signed [SUM_W-1:0] GRAD_MAX = SUM_W'((1 << (GRAD_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] GRAD_MIN = -SUM_W'(1 << (GRAD_W - 1));

  function automatic logic signed [GRAD_W-1:0] round_saturate(logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-1:0] rounded;
    rounded = (value + ROUND_HALF) >>> LANE_W;
    if (rounded >= GRAD_MAX) begin
      return GRAD_W'(GRAD_MAX);
    end else if (rounded < GRAD_MIN) begin
      return GRAD_W'(GRAD_MIN);
    end
    return GRAD_W'(rounded);
  endfunction
  assign result = round_saturate(value);
endmodule
