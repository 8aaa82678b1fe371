// Deskew of one ADC tributary by skew_int whole samples and skew_frac/64 of
// a sample. A four-tap cubic Lagrange filter runs over the block and the
// last seven samples of the previous valid block, with taps looked up once
// per block from the fraction.
module fd_fe_deskew
  import fd_pkg::*;
#(
    localparam int SAMPLE_W = 13
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             in_valid,
    input  adc_vec_t                         in_samples,
    input  logic     [    2:0]               in_skew_int,
    input  logic     [    5:0]               in_skew_frac,
    output logic                             out_valid,
    output logic     [SPB-1:0][SAMPLE_W-1:0] out_samples
);

  localparam int TAPS = 4;
  localparam int TAP_W = 14;
  localparam int TAP_FRAC = 12;
  localparam int FRAC_W = 6;
  localparam int FRACS = 1 << FRAC_W;
  localparam int SKEW_MAX = 4;
  localparam int HISTORY = SKEW_MAX + TAPS - 1;
  localparam int EXTENDED = HISTORY + SPB;
  localparam int WINDOW = SPB + TAPS - 1;
  localparam int GROUP_SAMPLES = 2;
  localparam int GROUPS = SPB / GROUP_SAMPLES;

  typedef logic signed [TAP_W-1:0] tap_t;
  typedef tap_t [TAPS-1:0] tap_set_t;
  typedef tap_set_t [FRACS-1:0] tap_table_t;

  // Lagrange taps at f/64
  function automatic tap_table_t build_taps();
    tap_table_t table_value;
    for (int frac = 0; frac < FRACS; frac++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        table_value[frac][tap] = tap_t'(fd_math_pkg::lagrange_tap(tap, frac, FRACS, TAP_FRAC));
      end
    end
    return table_value;
  endfunction

  localparam tap_table_t TAP_TABLE = build_taps();

  logic [2:0] valid_q;
  adc_t [HISTORY-1:0] history_q;
  adc_t [EXTENDED-1:0] extended;
  adc_t [WINDOW-1:0] window;
  logic [2:0] shift;
  adc_t [WINDOW-1:0] window_q;
  tap_set_t taps_q;

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], in_valid};
    end
  end

  // Previous block history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (in_valid) begin
      history_q <= in_samples[SPB-1-:HISTORY];
    end
  end

  // Whole-sample window
  always_comb begin
    for (int i = 0; i < HISTORY; i++) begin
      extended[i] = history_q[i];
    end
    for (int i = 0; i < SPB; i++) begin
      extended[HISTORY+i] = in_samples[i];
    end
  end

  // Whole-sample shift
  assign shift = (in_skew_int > 3'(SKEW_MAX)) ? 3'(SKEW_MAX) : in_skew_int;

  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      window[i] = extended[i+SKEW_MAX-int'(shift)];
    end
  end

  // Window and taps register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      window_q <= window;
      taps_q   <= TAP_TABLE[in_skew_frac];
    end
  end

  // Filter per output sample. Every pair of outputs has its own copy of the
  // two filter stage valids, so one flop enables about 200 register bits.
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    logic [1:0] valid_replica_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_replica_q <= '0;
      end else begin
        valid_replica_q <= {valid_replica_q[0], in_valid};
      end
    end

    for (genvar slot = 0; slot < GROUP_SAMPLES; slot++) begin : g_sample
      localparam int N = group * GROUP_SAMPLES + slot;

      fd_fe_deskew_tap u_tap (
          .clk        (clk),
          .stage_valid(valid_replica_q),
          .in_taps    (taps_q),
          .in_window  (window_q[N+:TAPS]),
          .out_sample (out_samples[N])
      );
    end
  end

  assign out_valid = valid_q[2];

endmodule
