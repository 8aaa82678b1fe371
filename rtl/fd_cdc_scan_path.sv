// One bin path of the dispersion scan engine. Per beat it takes one bin of the
// head row, normalizes its four products to 16 bits in two shift stages and
// turns them by the candidate's ramp phase for its bin.
module fd_cdc_scan_path
  import fd_pkg::*;
  import fd_cdc_scan_pkg::*;
#(
    parameter int PATH = 0
) (
    input  logic                              clk,
    input  logic           [             4:0] load,
    input  scan_acc_set_t                     head,
    input  logic           [SCAN_SHIFT_W-1:0] shift,
    input  logic signed    [ SCAN_BETA_W-1:0] beta,
    input  logic           [ SCAN_BETA_W-1:0] beat_base,
    output scan_term_set_t                    term
);

  // Local sizes
  localparam int PRODUCTS = 4;
  localparam int COMPONENTS = 2 * PRODUCTS;
  localparam int COARSE_W = 32;
  localparam int FFT_SHIFT = $clog2(FFT_N);
  localparam int MULT_W = SCAN_VALUE_W + TRIG_W;

  // Views and products
  typedef logic signed [COMPONENTS-1:0][SCAN_ACC_W-1:0] acc_view_t;
  typedef logic signed [COMPONENTS-1:0][SCAN_TERM_W-1:0] term_view_t;

  typedef struct packed {
    logic signed [MULT_W-1:0] rc;
    logic signed [MULT_W-1:0] is;
    logic signed [MULT_W-1:0] rs;
    logic signed [MULT_W-1:0] ic;
  } partial_t;

  acc_view_t head_view;
  logic signed [COMPONENTS-1:0][COARSE_W-1:0] coarse_q1;
  logic [SCAN_BETA_W-1:0] offset_q1;
  logic signed [COMPONENTS-1:0][SCAN_VALUE_W-1:0] value_q2;
  logic signed [COMPONENTS-1:0][SCAN_VALUE_W-1:0] value_q3;
  logic [PHASE_W-1:0] phase_q2;
  // The low phase bits are truncated, as in fd_trig.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SCAN_BETA_W-1:0] ramp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [TRIG_W-1:0] cosine;
  logic signed [TRIG_W-1:0] sine;
  logic signed [TRIG_W-1:0] cosine_q3;
  logic signed [TRIG_W-1:0] sine_q3;
  partial_t [PRODUCTS-1:0] partial_q4;
  term_view_t term_q5;

  assign head_view = head;

  // Coarse shift and ramp share
  always_ff @(posedge clk) begin
    if (load[0]) begin
      for (int component = 0; component < COMPONENTS; component++) begin
        coarse_q1[component] <= COARSE_W'($signed(head_view[component]) >>> (16 * shift[5:4]));
      end
      offset_q1 <= SCAN_BETA_W'(beta * PATH);
    end
  end

  // Fine shift and bin ramp
  assign ramp = (beat_base + offset_q1) << FFT_SHIFT;

  // Fine shift register
  always_ff @(posedge clk) begin
    if (load[1]) begin
      for (int component = 0; component < COMPONENTS; component++) begin
        value_q2[component] <= SCAN_VALUE_W'($signed(coarse_q1[component]) >>> shift[3:0]);
      end
      phase_q2 <= ramp[SCAN_BETA_W-1-:PHASE_W];
    end
  end

  // Sine and cosine
  fd_trig u_trig (
      .phase (phase_q2),
      .cosine(cosine),
      .sine  (sine)
  );

  // Product operands register
  always_ff @(posedge clk) begin
    if (load[2]) begin
      value_q3  <= value_q2;
      cosine_q3 <= cosine;
      sine_q3   <= sine;
    end
  end

  // Pair products
  always_ff @(posedge clk) begin
    if (load[3]) begin
      for (int pair = 0; pair < PRODUCTS; pair++) begin
        partial_q4[pair].rc <= MULT_W'($signed(value_q3[2*pair+1])) * MULT_W'(cosine_q3);
        partial_q4[pair].is <= MULT_W'($signed(value_q3[2*pair])) * MULT_W'(sine_q3);
        partial_q4[pair].rs <= MULT_W'($signed(value_q3[2*pair+1])) * MULT_W'(sine_q3);
        partial_q4[pair].ic <= MULT_W'($signed(value_q3[2*pair])) * MULT_W'(cosine_q3);
      end
    end
  end

  // Complex sums
  always_ff @(posedge clk) begin
    if (load[4]) begin
      for (int pair = 0; pair < PRODUCTS; pair++) begin
        term_q5[2*pair+1] <= SCAN_TERM_W'(partial_q4[pair].rc) - SCAN_TERM_W'(partial_q4[pair].is);
        term_q5[2*pair]   <= SCAN_TERM_W'(partial_q4[pair].rs) + SCAN_TERM_W'(partial_q4[pair].ic);
      end
    end
  end

  // Output term
  assign term = term_q5;

endmodule
