// Output power averages and the RDE ring thresholds scaled to them. Every
// block's mean output power per polarization updates a running average over
// 1024 blocks, which is kept for the last 32 blocks by seq. A block's thresholds
// come from the average after the block 16 before it, so the average can be
// formed beside the error pipeline and reach the ring decision in time.
module fd_eq_power
  import fd_pkg::*;
  import fd_equalizer_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         in_valid,
    input  logic             [SEQ_W-1:0]                 in_seq,
    input  logic             [LANES-1:0][POWER_SQ_W-1:0] in_power_x,
    input  logic             [LANES-1:0][POWER_SQ_W-1:0] in_power_y,
    output ring_thresholds_t                             out_thresholds_x,
    output ring_thresholds_t                             out_thresholds_y
);

  // Local widths
  localparam int POLARIZATIONS = 2;
  localparam int POL_X = 0;
  localparam int POL_Y = 1;
  localparam int POWER_LATENCY = 2;
  localparam int TREE_LATENCY = (LANE_W + 1) / 2;
  localparam int SUM_W = POWER_SQ_W + LANE_W;
  localparam int DIFFERENCE_W = POWER_SQ_W + 2;
  localparam int PRODUCT_W = POWER_SQ_W + 21;
  localparam logic [POWER_SQ_W-1:0] NOMINAL_POWER = POWER_SQ_W'(1 << NOMINAL_POWER_SHIFT);

  typedef logic [POWER_SQ_W-1:0] power_t;

  // Nominal ring thresholds
  localparam logic [THRESHOLDS_16QAM-1:0][20:0] THRESHOLD_16QAM = {21'd734174, 21'd314646};
  localparam logic [THRESHOLDS_64QAM-1:0][20:0] THRESHOLD_64QAM = {
    21'd1078784, 21'd827904, 21'd677376, 21'd526848, 21'd376320, 21'd275968, 21'd175616, 21'd75264
  };

  // floor(threshold · power / 2^19)
  function automatic logic [THRESHOLD_W-1:0] scale_threshold(logic [20:0] threshold, power_t power);
    logic [PRODUCT_W-1:0] product;
    product = PRODUCT_W'(threshold) * PRODUCT_W'(power);
    return THRESHOLD_W'(product >> NOMINAL_POWER_SHIFT);
  endfunction

  // Block seq beside the error stages and the tree
  localparam int SEQ_LATENCY = POWER_LATENCY + TREE_LATENCY;

  logic [SEQ_LATENCY-1:0] seq_valid_q;
  logic [SEQ_LATENCY-1:0][SEQ_W-1:0] seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_valid_q <= '0;
    end else begin
      seq_valid_q <= {seq_valid_q[SEQ_LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      seq_q[0] <= in_seq;
    end
    for (int stage = 1; stage < SEQ_LATENCY; stage++) begin
      if (seq_valid_q[stage-1]) begin
        seq_q[stage] <= seq_q[stage-1];
      end
    end
  end

  // Lane sums per polarization
  logic [POLARIZATIONS-1:0][SUM_W-1:0] sum;
  logic sum_valid;

  fd_adder_tree #(
      .COLUMNS(POLARIZATIONS),
      .N      (LANES),
      .IN_W   (POWER_SQ_W),
      .SIGNED (1'b0)
  ) u_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seq_valid_q[POWER_LATENCY-1]),
      .in_data  ({in_power_y, in_power_x}),
      .out_valid(sum_valid),
      .out_sum  (sum)
  );

  // Running averages and their history by seq
  power_t [POLARIZATIONS-1:0] average_q;
  power_t [POLARIZATIONS-1:0] average_next;
  power_t [POWER_DEPTH-1:0][POLARIZATIONS-1:0] history_q;
  logic [POWER_ADDR_W-1:0] write_slot;

  assign write_slot = seq_q[SEQ_LATENCY-1][POWER_ADDR_W-1:0];

  always_comb begin
    for (int pol = 0; pol < POLARIZATIONS; pol++) begin
      logic signed [DIFFERENCE_W-1:0] difference;
      difference = $signed(DIFFERENCE_W'(sum[pol] >> LANE_W)) -
          $signed(DIFFERENCE_W'(average_q[pol]));
      average_next[pol] =
          POWER_SQ_W'($signed(DIFFERENCE_W'(average_q[pol])) + (difference >>> POWER_SHIFT));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      average_q <= {POLARIZATIONS{NOMINAL_POWER}};
      history_q <= {(POWER_DEPTH * POLARIZATIONS) {NOMINAL_POWER}};
    end else if (sum_valid) begin
      average_q <= average_next;
      history_q[write_slot] <= average_next;
    end
  end

  // Average of the block POWER_LAG before
  logic [POWER_ADDR_W-1:0] read_slot;
  power_t [POLARIZATIONS-1:0] lag_average_q1;
  logic valid_q1;

  assign read_slot = POWER_ADDR_W'(in_seq - SEQ_W'(POWER_LAG));

  always_ff @(posedge clk) begin
    if (in_valid) begin
      lag_average_q1 <= history_q[read_slot];
    end
  end

  // Scaled thresholds, in step with the error stage that decides the ring
  ring_thresholds_t [POLARIZATIONS-1:0] thresholds_q2;

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      for (int pol = 0; pol < POLARIZATIONS; pol++) begin
        for (int index = 0; index < THRESHOLDS_16QAM; index++) begin
          thresholds_q2[pol].qam16[index] <=
              scale_threshold(THRESHOLD_16QAM[index], lag_average_q1[pol]);
        end
        for (int index = 0; index < THRESHOLDS_64QAM; index++) begin
          thresholds_q2[pol].qam64[index] <=
              scale_threshold(THRESHOLD_64QAM[index], lag_average_q1[pol]);
        end
      end
    end
  end

  assign out_thresholds_x = thresholds_q2[POL_X];
  assign out_thresholds_y = thresholds_q2[POL_Y];

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= in_valid;
    end
  end

endmodule
