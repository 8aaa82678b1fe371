// One equalizer lane: the butterfly output of one symbol time for both
// polarizations. Each tap module forms the four filters' products of its tap,
// and the lane's sum module adds the 30 terms of each output component and
// rounds them. The lane is split by tap so that every piece can be laid out.
// The valid arrives one cycle before the samples and coefficients, so that
// each tap can take it from a copy of its own.
module fd_eq_lane
  import fd_pkg::*;
  import fd_equalizer_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  cplx_t     [TAPS-1:0] in_x,
    input  cplx_t     [TAPS-1:0] in_y,
    input  coef_set_t            in_coef,
    output cplx_t                out_x,
    output cplx_t                out_y
);

  // Tap valid copies. Every tap has its own flop, because each tap registers
  // 448 product bits on its valid. The synthesis flow keeps every *_replica_q
  // flop apart.
  logic [TAPS-1:0] tap_valid_replica_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid_replica_q <= '0;
    end else begin
      tap_valid_replica_q <= {TAPS{in_valid}};
    end
  end

  // Tap terms
  logic [TAPS-1:0][FILTERS-1:0][FILTER_TERM_W-1:0] tap_term_re;
  logic [TAPS-1:0][FILTERS-1:0][FILTER_TERM_W-1:0] tap_term_im;
  logic [LANE_COLUMNS-1:0][FILTER_TERMS-1:0][FILTER_TERM_W-1:0] term;

  for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
    coef_t [FILTERS-1:0] tap_coef;

    for (genvar filter = 0; filter < FILTERS; filter++) begin : g_filter
      assign tap_coef[filter] = in_coef[filter][tap];
    end

    fd_eq_lane_tap u_tap (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (tap_valid_replica_q[tap]),
        .in_x       (in_x[tap]),
        .in_y       (in_y[tap]),
        .in_coef    (tap_coef),
        .out_term_re(tap_term_re[tap]),
        .out_term_im(tap_term_im[tap])
    );

    // Terms by output component, the X or Y input filter first
    assign term[LANE_COLUMN_X_RE][tap]      = tap_term_re[tap][FILTER_XX];
    assign term[LANE_COLUMN_X_RE][TAPS+tap] = tap_term_re[tap][FILTER_XY];
    assign term[LANE_COLUMN_X_IM][tap]      = tap_term_im[tap][FILTER_XX];
    assign term[LANE_COLUMN_X_IM][TAPS+tap] = tap_term_im[tap][FILTER_XY];
    assign term[LANE_COLUMN_Y_RE][tap]      = tap_term_re[tap][FILTER_YX];
    assign term[LANE_COLUMN_Y_RE][TAPS+tap] = tap_term_re[tap][FILTER_YY];
    assign term[LANE_COLUMN_Y_IM][tap]      = tap_term_im[tap][FILTER_YX];
    assign term[LANE_COLUMN_Y_IM][TAPS+tap] = tap_term_im[tap][FILTER_YY];
  end

  // Stage valids, from the tap copies to the terms
  localparam int STAGES = 3;

  logic [STAGES-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  // Output sums
  fd_eq_lane_sum u_sum (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(valid_q[STAGES-1]),
      .in_term (term),
      .out_x   (out_x),
      .out_y   (out_y)
  );

endmodule
