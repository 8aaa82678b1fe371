// Shared fixed-point helpers
package fd_math_pkg;

  // Values are passed sign-extended to FIXED_W bits, and every width is an
  // argument. Callers pass constant widths, so the extra bits fold away in
  // synthesis. A parameterized class would type the widths, but Yosys cannot
  // read two specializations of one class in the same design.
  localparam int FIXED_W = 64;

  typedef logic signed [FIXED_W-1:0] fixed_t;

  // Signed out_w-bit clamp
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

  // Round half up by shift bits, then clamp to out_w bits. The rounding sum
  // wraps at in_w bits, as it would in an in_w-bit adder.
  function automatic fixed_t round_saturate(fixed_t value, int in_w, int out_w, int shift);
    fixed_t rounded;
    rounded = value + ((shift > 0) ? fixed_t'(1) <<< (shift - 1) : fixed_t'(0));
    rounded = (rounded <<< (FIXED_W - in_w)) >>> (FIXED_W - in_w);
    return saturate(rounded >>> shift, out_w);
  endfunction

  // Complex product from its partial products, re = rr - ii and im = ri + ir,
  // each part rounded and clamped as in round_saturate
  typedef struct packed {
    fixed_t re;
    fixed_t im;
  } fixed_cplx_t;

  function automatic fixed_cplx_t product_round_saturate(
      fixed_t rr, fixed_t ii, fixed_t ri, fixed_t ir, int in_w, int out_w, int shift);
    fixed_cplx_t result;
    result.re = round_saturate(rr - ii, in_w, out_w, shift);
    result.im = round_saturate(ri + ir, in_w, out_w, shift);
    return result;
  endfunction

  // Quotient rounded half away from zero, for constant tables only
  function automatic longint round_ratio(longint numerator, longint denominator);
    longint magnitude;
    magnitude = (numerator < 0) ? -numerator : numerator;
    magnitude = (2 * magnitude + denominator) / (2 * denominator);
    return (numerator < 0) ? -magnitude : magnitude;
  endfunction

  // Cubic Lagrange tap for the points -1, 0, 1, 2 at the offset point / points
  // of a sample, with tap_frac fraction bits. Tap k weighs sample k - 1.
  function automatic longint lagrange_tap(int tap, int point, int points, int tap_frac);
    longint m;
    longint f;
    longint scale;
    m = longint'(points);
    f = longint'(point);
    scale = longint'(1) << tap_frac;
    case (tap)
      0: return round_ratio(-scale * f * (f - m) * (f - 2 * m), 6 * m * m * m);
      1: return round_ratio(scale * (f + m) * (f - m) * (f - 2 * m), 2 * m * m * m);
      2: return round_ratio(-scale * (f + m) * f * (f - 2 * m), 2 * m * m * m);
      default: return round_ratio(scale * (f + m) * f * (f - m), 6 * m * m * m);
    endcase
  endfunction

  // Signed sum clamped to out_w bits
  function automatic fixed_t add_saturate(fixed_t left, fixed_t right, int out_w);
    return saturate(left + right, out_w);
  endfunction

  // Derotation by cos - j sin from its partial products, rounded and clamped
  // as in product_round_saturate
  function automatic fixed_cplx_t derotate_round_saturate(fixed_t re_cos, fixed_t im_sin,
                                                          fixed_t im_cos, fixed_t re_sin, int in_w,
                                                          int out_w, int shift);
    return product_round_saturate(re_cos, -im_sin, im_cos, -re_sin, in_w, out_w, shift);
  endfunction

endpackage
