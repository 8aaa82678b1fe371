// Equivalence of deliberate test bug M03: the shared round and saturate functions at the widths of fd_eq_gradient_sum, as drawn (gold)
module cone import fd_pkg::*; import fd_equalizer_pkg::*; (input logic signed [GRAD_TERM_W + LANE_W-1:0] value, output logic signed [GRAD_W-1:0] result);
  localparam int SUM_W = GRAD_TERM_W + LANE_W;

  localparam int FIXED_W = 64;
  typedef logic signed [FIXED_W-1:0] fixed_t;

  function automatic fixed_t saturate(fixed_t value, int out_w);
    fixed_t max;
    fixed_t min;
    max = (fixed_t'(1) <<< (out_w - 1)) - 1;
    min = -(fixed_t'(1) <<< (out_w - 1));
    if (value > max) begin
      return max;
    end else if (value < min) begin
      return min;
    end
    return value;
  endfunction

  function automatic fixed_t round_saturate(fixed_t value, int in_w, int out_w, int shift);
    fixed_t rounded;
    rounded = value + ((shift > 0) ? fixed_t'(1) <<< (shift - 1) : fixed_t'(0));
    rounded = (rounded <<< (FIXED_W - in_w)) >>> (FIXED_W - in_w);
    return saturate(rounded >>> shift, out_w);
  endfunction

  assign result = GRAD_W'(round_saturate(value, SUM_W, GRAD_W, LANE_W));
endmodule
