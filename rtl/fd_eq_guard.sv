// Singularity guard. Each block's outputs are reduced and cross-correlated at
// every whole-symbol lag from -7 to 7, and a lag whose normalized correlation
// passes the threshold makes the block a hit. A run of guard_blocks hits
// raises the trigger for that block, which the unit turns into a Y-row reload.
module fd_eq_guard
  import fd_pkg::*;
  import fd_equalizer_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             in_valid,
    input  logic          [SHORT_ADDR_W-1:0] in_slot,
    input  logic                             in_enable,
    input  logic          [            15:0] in_threshold,
    input  logic          [             7:0] in_blocks,
    input  symbol_block_t                    in_block,
    output logic                             out_valid,
    output logic          [SHORT_ADDR_W-1:0] out_slot,
    output logic                             out_trigger
);

  // Local sizes
  localparam int EXTENDED = LANES + 2 * GUARD_LAG;
  localparam int SUM_W = GUARD_TERM_W + LANE_W;
  localparam int LANE_LATENCY = 2;
  localparam int TREE_LATENCY = (LANE_W + 1) / 2;
  localparam int TAG_LATENCY = LANE_LATENCY + TREE_LATENCY;
  localparam int MAGNITUDE_W = 2 * SUM_W;
  localparam int PRODUCT_W = 2 * SUM_W;
  localparam int COMPARE_W = PRODUCT_W + 16;
  localparam int RUN_W = 8;

  // Tag types
  typedef struct packed {
    logic [SHORT_ADDR_W-1:0] slot;
    logic enable;
    logic [15:0] threshold;
    logic [7:0] blocks;
  } tag_t;

  typedef struct packed {
    logic [SHORT_ADDR_W-1:0] slot;
    logic enable;
    logic [7:0] blocks;
  } decision_tag_t;

  // Reduced outputs with history
  red_t [LANES-1:0] reduced_x;
  red_t [LANES-1:0] reduced_y;
  red_t [2*GUARD_LAG-1:0] history_x_q;
  red_t [2*GUARD_LAG-1:0] history_y_q;
  red_t [EXTENDED-1:0] extended_x;
  red_t [EXTENDED-1:0] extended_y;
  red_t [EXTENDED-1:0] extended_x_q1;
  red_t [EXTENDED-1:0] extended_y_q1;
  logic valid_q1;
  tag_t tag_q1;

  // Reduced outputs
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      reduced_x[lane] = reduce_sample(in_block.x[lane]);
      reduced_y[lane] = reduce_sample(in_block.y[lane]);
    end
  end

  assign extended_x = {reduced_x, history_x_q};
  assign extended_y = {reduced_y, history_y_q};

  // History registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_x_q <= '0;
      history_y_q <= '0;
    end else if (in_valid) begin
      history_x_q <= extended_x[EXTENDED-1-:2*GUARD_LAG];
      history_y_q <= extended_y[EXTENDED-1-:2*GUARD_LAG];
    end
  end

  // Extended window register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      extended_x_q1 <= extended_x;
      extended_y_q1 <= extended_y;
      tag_q1 <= '{slot: in_slot, enable: in_enable, threshold: in_threshold, blocks: in_blocks};
    end
  end

  // Lane products
  logic [LANES-1:0][GUARD_COLUMNS-1:0][GUARD_TERM_W-1:0] lane_term;
  logic [GUARD_COLUMNS-1:0][LANES-1:0][GUARD_TERM_W-1:0] column_term;

  // Guard lane valid copies, one flop per group of eight lanes. The
  // synthesis flow keeps every *_replica_q flop apart.
  localparam int GROUP_LANES = 8;
  localparam int GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;

  logic [GROUPS-1:0] lane_valid_replica_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_replica_q <= '0;
    end else begin
      lane_valid_replica_q <= {GROUPS{in_valid}};
    end
  end

  // Guard lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    fd_eq_guard_lane u_lane (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(lane_valid_replica_q[lane/GROUP_LANES]),
        .in_x    (extended_x_q1[lane+GUARD_LAG]),
        .in_y    (extended_y_q1[lane+:GUARD_LAGS]),
        .out_term(lane_term[lane])
    );

    for (genvar column = 0; column < GUARD_COLUMNS; column++) begin : g_column
      assign column_term[column][lane] = lane_term[lane][column];
    end
  end

  // Tag pipeline
  logic [TAG_LATENCY-1:0] tag_valid_q;
  tag_t [TAG_LATENCY-1:0] tag_q;

  // Tag valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[TAG_LATENCY-2:0], valid_q1};
    end
  end

  // Tag register
  always_ff @(posedge clk) begin
    if (valid_q1) begin
      tag_q[0] <= tag_q1;
    end
    for (int stage = 1; stage < TAG_LATENCY; stage++) begin
      if (tag_valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // Correlation and power sums
  logic [GUARD_COLUMNS-1:0][SUM_W-1:0] sum;
  logic [GUARD_COLUMNS-1:0] sum_valid;

  for (genvar column = 0; column < GUARD_COLUMNS; column++) begin : g_tree
    fd_adder_tree #(
        .COLUMNS(1),
        .N      (LANES),
        .IN_W   (GUARD_TERM_W)
    ) u_tree (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (tag_valid_q[LANE_LATENCY-1]),
        .in_data  (column_term[column]),
        .out_valid(sum_valid[column]),
        .out_sum  (sum[column])
    );
  end

  // Squared magnitude
  function automatic logic [MAGNITUDE_W-1:0] square(logic signed [SUM_W-1:0] value);
    return MAGNITUDE_W'(value) * MAGNITUDE_W'(value);
  endfunction

  // Squared magnitudes and power
  logic [GUARD_LAGS-1:0][1:0][MAGNITUDE_W-1:0] component_square_q4;
  logic [PRODUCT_W-1:0] power_product_q4;
  logic valid_q4;
  tag_t tag_q4;

  // Squares register
  always_ff @(posedge clk) begin
    if (&sum_valid) begin
      for (int lag = 0; lag < GUARD_LAGS; lag++) begin
        component_square_q4[lag][0] <= square($signed(sum[2*lag]));
        component_square_q4[lag][1] <= square($signed(sum[2*lag+1]));
      end
      power_product_q4 <= PRODUCT_W'(sum[GUARD_POWER_X]) * PRODUCT_W'(sum[GUARD_POWER_Y]);
      tag_q4 <= tag_q[TAG_LATENCY-1];
    end
  end

  // Correlation against the scaled threshold
  logic [GUARD_LAGS-1:0][COMPARE_W-1:0] correlation_q5;
  logic [COMPARE_W-1:0] limit_q5;
  logic valid_q5;
  decision_tag_t tag_q5;

  // Correlation register
  always_ff @(posedge clk) begin
    if (valid_q4) begin
      for (int lag = 0; lag < GUARD_LAGS; lag++) begin
        correlation_q5[lag] <= (COMPARE_W'(component_square_q4[lag][0])
            + COMPARE_W'(component_square_q4[lag][1])) << 16;
      end
      limit_q5 <= COMPARE_W'(power_product_q4) * COMPARE_W'(tag_q4.threshold);
      tag_q5   <= '{slot: tag_q4.slot, enable: tag_q4.enable, blocks: tag_q4.blocks};
    end
  end

  logic hit_q6;
  logic valid_q6;
  decision_tag_t tag_q6;

  // Hit register
  always_ff @(posedge clk) begin
    if (valid_q5) begin
      hit_q6 <= 1'b0;
      for (int lag = 0; lag < GUARD_LAGS; lag++) begin
        if (correlation_q5[lag] > limit_q5) begin
          hit_q6 <= 1'b1;
        end
      end
      tag_q6 <= tag_q5;
    end
  end

  // Run of consecutive hits
  logic [RUN_W-1:0] run_q;
  logic [RUN_W:0] run_d;
  logic [RUN_W:0] run_needed;
  logic trigger;

  // Hit run
  assign run_d = {1'b0, run_q} + 1'b1;
  assign run_needed = (tag_q6.blocks == '0) ? (RUN_W + 1)'(1) : {1'b0, tag_q6.blocks};
  assign trigger = tag_q6.enable && hit_q6 && run_d >= run_needed;

  // Run register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
    end else if (valid_q6) begin
      if (!tag_q6.enable || !hit_q6 || trigger) begin
        run_q <= '0;
      end else begin
        run_q <= run_d[RUN_W-1:0];
      end
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    if (valid_q6) begin
      out_slot <= tag_q6.slot;
      out_trigger <= trigger;
    end
  end

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1  <= 1'b0;
      valid_q4  <= 1'b0;
      valid_q5  <= 1'b0;
      valid_q6  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_q1  <= in_valid;
      valid_q4  <= &sum_valid;
      valid_q5  <= valid_q4;
      valid_q6  <= valid_q5;
      out_valid <= valid_q6;
    end
  end

endmodule
