// Cubic Lagrange (Farrow) interpolator of both polarizations, with the
// fraction held for the block. The four Farrow polynomials are evaluated
// once per block by a table lookup on mu, and each output sample is a
// four-tap filter over the block and the last six samples of the previous
// valid block.
module fd_tr_farrow
  import fd_pkg::*;
#(
    localparam int HISTORY  = 6,
    localparam int EXTENDED = SPB + HISTORY,
    localparam int OUTPUTS  = SPB + 2
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  cplx_t [EXTENDED-1:0] in_x,
    input  cplx_t [EXTENDED-1:0] in_y,
    input  logic                 in_sample,
    input  logic  [         7:0] in_mu,
    output logic                 out_valid,
    output cplx_t [ OUTPUTS-1:0] out_x,
    output cplx_t [ OUTPUTS-1:0] out_y
);

  // Local sizes
  localparam int TAPS = 4;
  localparam int TAP_W = 16;
  localparam int TAP_FRAC = 14;
  localparam int MU_W = 8;
  localparam int MUS = 1 << MU_W;
  localparam int GROUP_W = 4;
  localparam int GROUPS = 1 << GROUP_W;
  localparam int WINDOW = SPB + 5;
  localparam int COMPONENTS = 4;

  // Tap types
  typedef logic signed [TAP_W-1:0] tap_t;
  typedef tap_t [TAPS-1:0] tap_set_t;
  typedef tap_set_t [MUS-1:0] tap_table_t;

  // Lagrange taps at mu/256
  function automatic tap_table_t build_taps();
    tap_table_t table_value;
    for (int mu = 0; mu < MUS; mu++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        table_value[mu][tap] = tap_t'(fd_math_pkg::lagrange_tap(tap, mu, MUS, TAP_FRAC));
      end
    end
    return table_value;
  endfunction

  localparam tap_table_t TAP_TABLE = build_taps();

  // Stage valids
  logic [4:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[3:0], in_valid};
    end
  end

  // Tap lookup and window shift
  tap_set_t [GROUPS-1:0] candidate_q;
  logic [MU_W-GROUP_W-1:0] group_q;
  tap_set_t taps_q;
  comp_t [COMPONENTS-1:0][WINDOW-1:0] window_q;
  comp_t [COMPONENTS-1:0][WINDOW-1:0] window_q2;

  // Candidate taps register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int group = 0; group < GROUPS; group++) begin
        candidate_q[group] <= TAP_TABLE[group*GROUPS+int'(in_mu[GROUP_W-1:0])];
      end
      group_q <= in_mu[MU_W-1:GROUP_W];
      for (int q = 0; q < WINDOW; q++) begin
        window_q[0][q] <= in_x[q+1-int'(in_sample)].re;
        window_q[1][q] <= in_x[q+1-int'(in_sample)].im;
        window_q[2][q] <= in_y[q+1-int'(in_sample)].re;
        window_q[3][q] <= in_y[q+1-int'(in_sample)].im;
      end
    end
  end

  // Selected taps register
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      taps_q    <= candidate_q[group_q];
      window_q2 <= window_q;
    end
  end

  // Filter per output sample. Every output has its own copy of the three
  // filter stage valids, because one output holds about 400 register bits.
  // The synthesis flow keeps every *_replica_q flop apart.
  for (genvar i = 0; i < OUTPUTS; i++) begin : g_output
    logic [2:0] valid_replica_q;
    comp_t [COMPONENTS-1:0][TAPS-1:0] window;
    comp_t [COMPONENTS-1:0] result;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_replica_q <= '0;
      end else begin
        valid_replica_q <= {valid_replica_q[1:0], valid_q[0]};
      end
    end

    // Output sample filters
    always_comb begin
      for (int c = 0; c < COMPONENTS; c++) begin
        window[c] = window_q2[c][i+:TAPS];
      end
    end

    fd_tr_farrow_output u_output (
        .clk        (clk),
        .stage_valid(valid_replica_q),
        .in_taps    (taps_q),
        .in_window  (window),
        .out_result (result)
    );

    assign out_x[i].re = result[0];
    assign out_x[i].im = result[1];
    assign out_y[i].re = result[2];
    assign out_y[i].im = result[3];
  end

  // Output assignments
  assign out_valid = valid_q[4];

endmodule
