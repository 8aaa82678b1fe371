// Score and ranking of the dispersion scan. The four beats of a candidate are
// summed into its tone matrix, reduced to 17 bits, and the squared magnitude of
// its determinant is the score. The greatest score of a pass wins, the earlier
// candidate on a tie, and the last candidate closes the pass. Clear drops the
// candidates in flight and closes an open pass.
module fd_cdc_scan_score
  import fd_pkg::*;
  import fd_cdc_scan_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
    input  logic                              in_valid,
    input  logic            [            1:0] in_beat,
    input  scan_candidate_t                   in_candidate,
    input  scan_sum_set_t                     in_sums,
    output logic                              pass_done,
    output logic signed     [SCAN_BETA_W-1:0] pass_beta
);

  // Local sizes
  localparam int STAGES = 6;
  localparam int DET_PRODUCT_W = 2 * SCAN_REDUCED_W;
  localparam int HALF_W = SCAN_DET_W / 2;
  localparam int SQUARE_W = SCAN_SCORE_W - 1;
  localparam int HIGH_SQUARE_W = SQUARE_W - 2 * HALF_W;

  // Reduced and partial types
  typedef struct packed {
    logic signed [SCAN_REDUCED_W-1:0] re;
    logic signed [SCAN_REDUCED_W-1:0] im;
  } reduced_t;

  typedef struct packed {
    logic signed [DET_PRODUCT_W-1:0] rr;
    logic signed [DET_PRODUCT_W-1:0] ii;
    logic signed [DET_PRODUCT_W-1:0] ri;
    logic signed [DET_PRODUCT_W-1:0] ir;
  } det_partial_t;

  typedef struct packed {
    logic signed [2*HALF_W-1:0] high_high;
    logic signed [2*HALF_W-1:0] high_low;
    logic [2*HALF_W-1:0] low_low;
  } square_partial_t;

  // Sum and reduction
  function automatic scan_sum_t add_sum(input scan_sum_t left, input scan_sum_t right);
    scan_sum_t sum;
    sum.re = left.re + right.re;
    sum.im = left.im + right.im;
    return sum;
  endfunction

  function automatic reduced_t reduce(input scan_sum_t sum);
    reduced_t reduced;
    reduced.re = SCAN_REDUCED_W'(sum.re >>> SCAN_REDUCE_SHIFT);
    reduced.im = SCAN_REDUCED_W'(sum.im >>> SCAN_REDUCE_SHIFT);
    return reduced;
  endfunction

  // Determinant partials
  function automatic det_partial_t complex_partial(input reduced_t left, input reduced_t right);
    det_partial_t partial;
    partial.rr = DET_PRODUCT_W'(left.re) * DET_PRODUCT_W'(right.re);
    partial.ii = DET_PRODUCT_W'(left.im) * DET_PRODUCT_W'(right.im);
    partial.ri = DET_PRODUCT_W'(left.re) * DET_PRODUCT_W'(right.im);
    partial.ir = DET_PRODUCT_W'(left.im) * DET_PRODUCT_W'(right.re);
    return partial;
  endfunction

  // The square splits its operand at bit HALF_W, so each product stays near 18 bits.
  function automatic square_partial_t square_partial(input logic signed [SCAN_DET_W-1:0] value);
    square_partial_t partial;
    logic signed [HALF_W-1:0] high;
    logic [HALF_W-1:0] low;
    high = value[SCAN_DET_W-1:HALF_W];
    low = value[HALF_W-1:0];
    partial.high_high = (2 * HALF_W)'(high) * (2 * HALF_W)'(high);
    partial.high_low = (2 * HALF_W)'(high) * $signed({1'b0, low});
    partial.low_low = (2 * HALF_W)'(low) * (2 * HALF_W)'(low);
    return partial;
  endfunction

  // Square assembly
  function automatic logic [SQUARE_W-1:0] square_sum(input square_partial_t partial);
    logic [SQUARE_W-1:0] joined;
    logic signed [SQUARE_W-1:0] middle;
    joined = {partial.high_high[HIGH_SQUARE_W-1:0], partial.low_low};
    middle = SQUARE_W'(partial.high_low) <<< (HALF_W + 1);
    return joined + middle;
  endfunction

  // Stage registers
  logic [STAGES-1:0] valid_q;
  scan_candidate_t [STAGES-1:0] candidate_q;
  scan_sum_set_t beat_sum_q;
  det_partial_t det_xxyy_q2;
  det_partial_t det_xyyx_q2;
  logic signed [SCAN_DET_W-1:0] det_re_q3;
  logic signed [SCAN_DET_W-1:0] det_im_q3;
  square_partial_t square_re_q4;
  square_partial_t square_im_q4;
  logic [SQUARE_W-1:0] square_re_q5;
  logic [SQUARE_W-1:0] square_im_q5;
  logic [SCAN_SCORE_W-1:0] score_q6;
  logic [SCAN_SCORE_W-1:0] best_score_q;
  logic signed [SCAN_BETA_W-1:0] best_beta_q;
  logic pass_open_q;
  logic pass_done_q;
  logic signed [SCAN_BETA_W-1:0] pass_beta_q;
  logic take;
  reduced_t reduced_xx;
  reduced_t reduced_xy;
  reduced_t reduced_yx;
  reduced_t reduced_yy;

  // Candidate valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid && (in_beat == 2'd3)};
    end
  end

  // Beat sums
  always_ff @(posedge clk) begin
    if (in_valid) begin
      candidate_q[0] <= in_candidate;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (valid_q[stage-1]) begin
        candidate_q[stage] <= candidate_q[stage-1];
      end
    end
  end

  // Sum of the four beats
  always_ff @(posedge clk) begin
    if (in_valid) begin
      if (in_beat == 2'd0) begin
        beat_sum_q <= in_sums;
      end else begin
        beat_sum_q.xx <= add_sum(beat_sum_q.xx, in_sums.xx);
        beat_sum_q.xy <= add_sum(beat_sum_q.xy, in_sums.xy);
        beat_sum_q.yx <= add_sum(beat_sum_q.yx, in_sums.yx);
        beat_sum_q.yy <= add_sum(beat_sum_q.yy, in_sums.yy);
      end
    end
  end

  // Determinant products
  assign reduced_xx = reduce(beat_sum_q.xx);
  assign reduced_xy = reduce(beat_sum_q.xy);
  assign reduced_yx = reduce(beat_sum_q.yx);
  assign reduced_yy = reduce(beat_sum_q.yy);

  // Determinant product register
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      det_xxyy_q2 <= complex_partial(reduced_xx, reduced_yy);
      det_xyyx_q2 <= complex_partial(reduced_xy, reduced_yx);
    end
  end

  // Determinant stage
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      det_re_q3 <= (SCAN_DET_W'(det_xxyy_q2.rr) - SCAN_DET_W'(det_xxyy_q2.ii))
          - (SCAN_DET_W'(det_xyyx_q2.rr) - SCAN_DET_W'(det_xyyx_q2.ii));
      det_im_q3 <= (SCAN_DET_W'(det_xxyy_q2.ri) + SCAN_DET_W'(det_xxyy_q2.ir))
          - (SCAN_DET_W'(det_xyyx_q2.ri) + SCAN_DET_W'(det_xyyx_q2.ir));
    end
  end

  // Partial squares and sums
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      square_re_q4 <= square_partial(det_re_q3);
      square_im_q4 <= square_partial(det_im_q3);
    end
  end

  // Square sums register
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      square_re_q5 <= square_sum(square_re_q4);
      square_im_q5 <= square_sum(square_im_q4);
    end
  end

  // Score register
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      score_q6 <= SCAN_SCORE_W'(square_re_q5) + SCAN_SCORE_W'(square_im_q5);
    end
  end

  // Pass ranking
  assign take = !pass_open_q || (score_q6 > best_score_q);

  // Pass control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_open_q <= 1'b0;
      pass_done_q <= 1'b0;
    end else if (clear) begin
      pass_open_q <= 1'b0;
      pass_done_q <= 1'b0;
    end else begin
      pass_done_q <= valid_q[5] && candidate_q[5].last;
      if (valid_q[5]) begin
        pass_open_q <= !candidate_q[5].last;
      end
    end
  end

  // Best candidate
  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      if (take) begin
        best_score_q <= score_q6;
        best_beta_q  <= candidate_q[5].beta;
      end
      pass_beta_q <= take ? candidate_q[5].beta : best_beta_q;
    end
  end

  // Output assignments
  assign pass_done = pass_done_q;
  assign pass_beta = pass_beta_q;

endmodule
