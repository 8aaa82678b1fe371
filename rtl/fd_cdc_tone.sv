// Clock tone sums over the filtered bins of both polarizations. Each bin pair
// gives four products, and a pipelined adder tree sums them into one tone_fb_t per block.
module fd_cdc_tone
  import fd_pkg::*;
  import fd_cdc_scan_pkg::*;
#(
    parameter int FFT_SIZE = FFT_N,
    parameter int VALUE_W  = 16
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   in_valid,
    input  logic     [   SEQ_W-1:0]                in_seq,
    input  logic     [FFT_SIZE-1:0][2*VALUE_W-1:0] x_bins,
    input  logic     [FFT_SIZE-1:0][2*VALUE_W-1:0] y_bins,
    output tone_fb_t                               tone
);

  // Local sizes
  localparam int PAIRS = FFT_SIZE / 2;
  localparam int LEVELS = $clog2(PAIRS);
  localparam int TREE_RANKS = (LEVELS + 1) / 2;
  localparam int RANKS = 2 + TREE_RANKS;

  // Sum type and adder
  typedef scan_product_set_t sums_t;

  function automatic sums_t add(input sums_t left, input sums_t right);
    sums_t sum;
    sum.xx.re = left.xx.re + right.xx.re;
    sum.xx.im = left.xx.im + right.xx.im;
    sum.xy.re = left.xy.re + right.xy.re;
    sum.xy.im = left.xy.im + right.xy.im;
    sum.yx.re = left.yx.re + right.yx.re;
    sum.yx.im = left.yx.im + right.yx.im;
    sum.yy.re = left.yy.re + right.yy.re;
    sum.yy.im = left.yy.im + right.yy.im;
    return sum;
  endfunction

  // Valid and sequence pipeline
  logic [RANKS-1:0] valid_q;
  logic [RANKS-1:0][SEQ_W-1:0] seq_q;
  sums_t [PAIRS-1:0] leaf;

  // Rank valids and sequence numbers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[RANKS-2:0], in_valid};
    end
  end

  // Sequence pipeline
  always_ff @(posedge clk) begin
    if (in_valid) begin
      seq_q[0] <= in_seq;
    end
    for (int rank = 1; rank < RANKS; rank++) begin
      if (valid_q[rank-1]) begin
        seq_q[rank] <= seq_q[rank-1];
      end
    end
  end

  // Bin pair products
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    fd_cdc_tone_bin #(
        .VALUE_W(VALUE_W)
    ) u_bin (
        .clk   (clk),
        .load  ({valid_q[0], in_valid}),
        .x_low (x_bins[pair]),
        .x_high(x_bins[pair+PAIRS]),
        .y_low (y_bins[pair]),
        .y_high(y_bins[pair+PAIRS]),
        .xx    (leaf[pair].xx),
        .xy    (leaf[pair].xy),
        .yx    (leaf[pair].yx),
        .yy    (leaf[pair].yy)
    );
  end

  // Adder tree
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int COUNT = PAIRS >> level;
    sums_t [COUNT-1:0] value;

    // Tree leaves
    if (level == 0) begin : g_leaf
      assign value = leaf;
    end else begin : g_add
      sums_t [COUNT-1:0] sum;
      for (genvar node = 0; node < COUNT; node++) begin : g_node
        assign sum[node] = add(g_level[level-1].value[2*node], g_level[level-1].value[2*node+1]);
      end

      // Tree register levels
      if ((level % 2 == 0) || (level == LEVELS)) begin : g_register
        localparam int RANK = 1 + (level + 1) / 2;
        sums_t [COUNT-1:0] sum_q;
        always_ff @(posedge clk) begin
          if (valid_q[RANK-1]) begin
            sum_q <= sum;
          end
        end
        assign value = sum_q;
      end else begin : g_pass
        assign value = sum;
      end
    end
  end

  // Tone output
  assign tone.valid = valid_q[RANKS-1];
  assign tone.seq = seq_q[RANKS-1];
  assign tone.xx = g_level[LEVELS].value[0].xx;
  assign tone.xy = g_level[LEVELS].value[0].xy;
  assign tone.yx = g_level[LEVELS].value[0].yx;
  assign tone.yy = g_level[LEVELS].value[0].yy;

endmodule
