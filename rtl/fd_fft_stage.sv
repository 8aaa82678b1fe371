// One radix-2 decimation-in-frequency stage of the unrolled FFT, with all
// FFT_SIZE/2 butterflies in parallel. The last two stages only use the twiddles
// 1 and -j (or +j), so they take one cycle and the others three.
module fd_fft_stage #(
    parameter int FFT_SIZE = 64,
    parameter int STAGE = 0,
    parameter bit INVERSE = 1'b0,
    parameter int SHIFT = 1,
    parameter int DATA_W = 16
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  logic [FFT_SIZE-1:0][2*DATA_W-1:0] in_data,
    output logic                              out_valid,
    output logic [FFT_SIZE-1:0][2*DATA_W-1:0] out_data
);

  import fd_twiddle_rom::*;

  // Local sizes
  localparam int SPAN = FFT_SIZE >> (STAGE + 1);
  localparam int BUTTERFLIES = FFT_SIZE / 2;
  localparam int STAGES = $clog2(FFT_SIZE);
  localparam int RANKS = (STAGE >= STAGES - 2) ? 1 : 3;

  // Rank valids and loads
  logic [RANKS-1:0] valid_q;
  logic [RANKS-1:0] load;

  // Rank valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= load;
    end
  end

  // Single rank stage
  if (RANKS == 1) begin : g_single
    assign load = in_valid;
  end else begin : g_chain
    assign load = {valid_q[RANKS-2:0], in_valid};
  end

  assign out_valid = valid_q[RANKS-1];

  // Butterfly array
  for (genvar index = 0; index < BUTTERFLIES; index++) begin : g_butterfly
    localparam int GROUP = index / SPAN;
    localparam int OFFSET = index % SPAN;
    localparam int TOP = GROUP * 2 * SPAN + OFFSET;
    localparam int BOTTOM = TOP + SPAN;
    localparam twiddle_t TWIDDLE = twiddle(FFT_SIZE, OFFSET << STAGE);
    localparam logic signed [TWIDDLE_W-1:0] TWIDDLE_IM = INVERSE ? TWIDDLE.sine : -TWIDDLE.sine;

    // Butterfly instance
    fd_fft_butterfly #(
        .DATA_W      (DATA_W),
        .TWIDDLE_W   (TWIDDLE_W),
        .TWIDDLE_FRAC(TWIDDLE_FRAC),
        .TWIDDLE_RE  (TWIDDLE.cosine),
        .TWIDDLE_IM  (TWIDDLE_IM),
        .SHIFT       (SHIFT),
        .RANKS       (RANKS)
    ) u_butterfly (
        .clk       (clk),
        .load      (load),
        .top_in    (in_data[TOP]),
        .bottom_in (in_data[BOTTOM]),
        .top_out   (out_data[TOP]),
        .bottom_out(out_data[BOTTOM])
    );
  end

endmodule
