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

  localparam int COMPONENTS = 8;
  localparam int COMPONENT_W = $bits(tone_t) / 2;
  localparam int TREE_SUM_W = COMPONENT_W + LEVELS;

  typedef scan_product_set_t sums_t;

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

  // Adder tree over pairs. The sums wrap at the component width.
  logic [COMPONENTS-1:0][PAIRS-1:0][COMPONENT_W-1:0] tree_leaves;
  logic [COMPONENTS-1:0][TREE_SUM_W-1:0] tree_sums;
  logic [COMPONENTS-1:0][COMPONENT_W-1:0] pair_sums;
  sums_t total;
  /* verilator lint_off UNUSEDSIGNAL */
  // The rank valids already time the sums
  logic tree_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar component = 0; component < COMPONENTS; component++) begin : g_component
    for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair_leaf
      assign tree_leaves[component][pair] = leaf[pair][component*COMPONENT_W+:COMPONENT_W];
    end
    assign pair_sums[component] = COMPONENT_W'(tree_sums[component]);
  end

  assign total = sums_t'(pair_sums);

  fd_adder_tree #(
      .COLUMNS(COMPONENTS),
      .N      (PAIRS),
      .IN_W   (COMPONENT_W),
      .SIGNED (1'b1)
  ) u_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[1]),
      .in_data  (tree_leaves),
      .out_valid(tree_valid),
      .out_sum  (tree_sums)
  );

  // Tone output
  assign tone.valid = valid_q[RANKS-1];
  assign tone.seq = seq_q[RANKS-1];
  assign tone.xx = total.xx;
  assign tone.xy = total.xy;
  assign tone.yx = total.yx;
  assign tone.yy = total.yy;

endmodule
