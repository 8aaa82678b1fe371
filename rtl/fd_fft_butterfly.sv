// Radix-2 decimation-in-frequency butterfly with a constant twiddle. With
// three ranks the sum and difference take the first, the twiddle products
// the second, and the final add with rounding and saturation the third. A
// butterfly whose twiddle is 1, -j or +j needs no multiply, so it can run in
// one rank, where the rotation is a swap of operands.
module fd_fft_butterfly #(
    parameter int DATA_W = 16,
    parameter int TWIDDLE_W = 16,
    parameter int TWIDDLE_FRAC = 14,
    parameter logic signed [TWIDDLE_W-1:0] TWIDDLE_RE = 16384,
    parameter logic signed [TWIDDLE_W-1:0] TWIDDLE_IM = 0,
    parameter int SHIFT = 1,
    parameter int RANKS = 3
) (
    input  logic                clk,
    input  logic [   RANKS-1:0] load,
    input  logic [2*DATA_W-1:0] top_in,
    input  logic [2*DATA_W-1:0] bottom_in,
    output logic [2*DATA_W-1:0] top_out,
    output logic [2*DATA_W-1:0] bottom_out
);

  localparam int SUM_W = DATA_W + 1;
  localparam int PRODUCT_W = SUM_W + TWIDDLE_W;
  localparam int WIDE_W = PRODUCT_W + 2;
  localparam int PRODUCT_SHIFT = TWIDDLE_FRAC + SHIFT;

  typedef fd_math_pkg::fixed_t fixed_t;
  localparam logic signed [TWIDDLE_W-1:0] UNIT = TWIDDLE_W'(1) <<< TWIDDLE_FRAC;
  localparam bit TWIDDLE_ONE = (TWIDDLE_RE == UNIT) && (TWIDDLE_IM == 0);
  localparam bit TWIDDLE_MINUS_J = (TWIDDLE_RE == 0) && (TWIDDLE_IM == -UNIT);
  localparam bit TWIDDLE_PLUS_J = (TWIDDLE_RE == 0) && (TWIDDLE_IM == UNIT);

  typedef struct packed {
    logic signed [DATA_W-1:0] re;
    logic signed [DATA_W-1:0] im;
  } value_t;

  value_t top;
  value_t bottom;

  // Operands
  assign top = top_in;
  assign bottom = bottom_in;

  // One rank, twiddle of 1, -j or +j
  if (RANKS == 1) begin : g_direct
    value_t top_q1;
    value_t bottom_q1;
    logic signed [WIDE_W-1:0] rotated_re;
    logic signed [WIDE_W-1:0] rotated_im;

    if (!(TWIDDLE_ONE || TWIDDLE_MINUS_J || TWIDDLE_PLUS_J)) begin : g_twiddle_check
      $error("a one-rank butterfly needs a twiddle of 1, -j or +j");
    end

    // Rotation by operand choice
    if (TWIDDLE_ONE) begin : g_one
      assign rotated_re = WIDE_W'(top.re) - WIDE_W'(bottom.re);
      assign rotated_im = WIDE_W'(top.im) - WIDE_W'(bottom.im);
    end else if (TWIDDLE_MINUS_J) begin : g_minus_j
      assign rotated_re = WIDE_W'(top.im) - WIDE_W'(bottom.im);
      assign rotated_im = WIDE_W'(bottom.re) - WIDE_W'(top.re);
    end else begin : g_plus_j
      assign rotated_re = WIDE_W'(bottom.im) - WIDE_W'(top.im);
      assign rotated_im = WIDE_W'(top.re) - WIDE_W'(bottom.re);
    end

    // Sum and rotated difference
    always_ff @(posedge clk) begin
      if (load[0]) begin
        top_q1.re <= DATA_W'(fd_math_pkg::round_saturate(
            WIDE_W'(WIDE_W'(top.re) + WIDE_W'(bottom.re)), WIDE_W, DATA_W, SHIFT
        ));
        top_q1.im <= DATA_W'(fd_math_pkg::round_saturate(
            WIDE_W'(WIDE_W'(top.im) + WIDE_W'(bottom.im)), WIDE_W, DATA_W, SHIFT
        ));
        bottom_q1.re <= DATA_W'(fd_math_pkg::round_saturate(rotated_re, WIDE_W, DATA_W, SHIFT));
        bottom_q1.im <= DATA_W'(fd_math_pkg::round_saturate(rotated_im, WIDE_W, DATA_W, SHIFT));
      end
    end

    assign top_out = top_q1;
    assign bottom_out = bottom_q1;

  end else begin : g_pipelined
    typedef struct packed {
      logic signed [SUM_W-1:0] re;
      logic signed [SUM_W-1:0] im;
    } sum_t;

    sum_t sum_q1;
    sum_t difference_q1;
    sum_t sum_q2;
    logic signed [PRODUCT_W-1:0] product_rr_q2;
    logic signed [PRODUCT_W-1:0] product_ii_q2;
    logic signed [PRODUCT_W-1:0] product_ri_q2;
    logic signed [PRODUCT_W-1:0] product_ir_q2;
    fd_math_pkg::fixed_cplx_t rotated;
    value_t top_q3;
    value_t bottom_q3;

    if (RANKS != 3) begin : g_rank_check
      $error("a butterfly has one or three ranks");
    end

    // Sum and difference
    always_ff @(posedge clk) begin
      if (load[0]) begin
        sum_q1.re <= SUM_W'(top.re) + SUM_W'(bottom.re);
        sum_q1.im <= SUM_W'(top.im) + SUM_W'(bottom.im);
        difference_q1.re <= SUM_W'(top.re) - SUM_W'(bottom.re);
        difference_q1.im <= SUM_W'(top.im) - SUM_W'(bottom.im);
      end
    end

    // Twiddle products
    always_ff @(posedge clk) begin
      if (load[1]) begin
        sum_q2 <= sum_q1;
        product_rr_q2 <= PRODUCT_W'(difference_q1.re) * PRODUCT_W'(TWIDDLE_RE);
        product_ii_q2 <= PRODUCT_W'(difference_q1.im) * PRODUCT_W'(TWIDDLE_IM);
        product_ri_q2 <= PRODUCT_W'(difference_q1.re) * PRODUCT_W'(TWIDDLE_IM);
        product_ir_q2 <= PRODUCT_W'(difference_q1.im) * PRODUCT_W'(TWIDDLE_RE);
      end
    end

    // Final add, rounding and saturation
    assign rotated = fd_math_pkg::product_round_saturate(
        fixed_t'(product_rr_q2),
        fixed_t'(product_ii_q2),
        fixed_t'(product_ri_q2),
        fixed_t'(product_ir_q2),
        WIDE_W,
        DATA_W,
        PRODUCT_SHIFT
    );

    always_ff @(posedge clk) begin
      if (load[2]) begin
        top_q3.re <= DATA_W'(fd_math_pkg::round_saturate(
            WIDE_W'(sum_q2.re), WIDE_W, DATA_W, SHIFT
        ));
        top_q3.im <= DATA_W'(fd_math_pkg::round_saturate(
            WIDE_W'(sum_q2.im), WIDE_W, DATA_W, SHIFT
        ));
        bottom_q3.re <= DATA_W'(rotated.re);
        bottom_q3.im <= DATA_W'(rotated.im);
      end
    end

    assign top_out = top_q3;
    assign bottom_out = bottom_q3;
  end

endmodule
