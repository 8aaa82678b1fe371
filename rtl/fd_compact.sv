// Log-depth compaction. Each kept item moves down by the number of dropped
// items before it, one binary digit of that distance per network level and
// lowest digit first, which keeps the items in order and never lets two of them meet.
module fd_compact #(
    parameter int ITEMS = 8,
    parameter int OUT_ITEMS = ITEMS,
    parameter int WIDTH = 8,
    localparam int COUNT_W = $clog2(ITEMS + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  logic [    ITEMS-1:0]            in_keep,
    input  logic [    ITEMS-1:0][WIDTH-1:0] in_data,
    output logic                            out_valid,
    output logic [  COUNT_W-1:0]            out_count,
    output logic [OUT_ITEMS-1:0]            out_keep,
    output logic [OUT_ITEMS-1:0][WIDTH-1:0] out_data
);

  // Local sizes
  localparam int LEVELS = $clog2(ITEMS);
  localparam int DISTANCE_W = (LEVELS > 0) ? LEVELS : 1;
  localparam int FIRST_LEVELS = (LEVELS + 1) / 2;

  // Item type
  typedef struct packed {
    logic keep;
    logic [DISTANCE_W-1:0] distance;
    logic [WIDTH-1:0] data;
  } item_t;

  logic [2:0] valid_q;

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], in_valid};
    end
  end

  assign out_valid = valid_q[2];

  // Stage 1 counts and distances
  logic [ITEMS-1:0][COUNT_W-1:0] prefix;
  item_t [ITEMS-1:0] items_d1;
  item_t [ITEMS-1:0] items_q1;
  logic [COUNT_W-1:0] count_q1;

  // Prefix counts
  always_comb begin
    for (int position = 0; position < ITEMS; position++) begin
      prefix[position] = COUNT_W'(in_keep[position]);
    end
    for (int level = 0; level < LEVELS; level++) begin
      for (int position = ITEMS - 1; position >= (1 << level); position--) begin
        prefix[position] = prefix[position] + prefix[position-(1<<level)];
      end
    end
    for (int position = 0; position < ITEMS; position++) begin
      items_d1[position].keep = in_keep[position];
      items_d1[position].distance = DISTANCE_W'(COUNT_W'(position) + COUNT_W'(in_keep[position])
                                               - prefix[position]);
      items_d1[position].data = in_data[position];
    end
  end

  // Stage 1 register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      items_q1 <= items_d1;
      count_q1 <= prefix[ITEMS-1];
    end
  end

  // Stage 2: low levels
  item_t [  ITEMS-1:0] items_d2;
  item_t [  ITEMS-1:0] items_q2;
  logic  [COUNT_W-1:0] count_q2;

  // Network levels, first half
  fd_compact_levels #(
      .ITEMS      (ITEMS),
      .MOVE_W     (DISTANCE_W),
      .WIDTH      (WIDTH),
      .FIRST_LEVEL(0),
      .LAST_LEVEL (FIRST_LEVELS)
  ) u_low_levels (
      .in_items (items_q1),
      .out_items(items_d2)
  );

  // Stage 2 register
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      items_q2 <= items_d2;
      count_q2 <= count_q1;
    end
  end

  // Stage 3: high levels
  item_t [ITEMS-1:0] items_3;

  // Network levels, second half
  fd_compact_levels #(
      .ITEMS      (ITEMS),
      .MOVE_W     (DISTANCE_W),
      .WIDTH      (WIDTH),
      .FIRST_LEVEL(FIRST_LEVELS),
      .LAST_LEVEL (LEVELS)
  ) u_high_levels (
      .in_items (items_q2),
      .out_items(items_3)
  );

  // Output register
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      out_count <= count_q2;
      for (int position = 0; position < OUT_ITEMS; position++) begin
        out_keep[position] <= items_3[position].keep;
        out_data[position] <= items_3[position].data;
      end
    end
  end

endmodule
