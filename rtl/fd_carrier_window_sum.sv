// Window sums of one value over the lane stream. The block is joined with the
// last 2 * WINDOW_N_MAX lanes before it, a prefix sum P and its prefix PP are
// built in Kogge-Stone stages of two levels, and each lane picks its terms:
//   rect = P[c + N] - P[c - N - 1]
//   tri  = PP[c + N] - 2 PP[c - 1] + PP[c - N - 2]
// The window shapes come from the parent at the two selection stages, and
// every sum wraps at WIDTH bits, which is exact because every result fits.
module fd_carrier_window_sum
  import fd_pkg::*;
  import fd_carrier_pkg::*;
#(
    parameter int WIDTH = 8
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             in_valid,
    input  logic [LANES-1:0][     WIDTH-1:0] in_value,
    input  logic [LANES-1:0][WINDOW_N_W-1:0] in_rect_window_n,
    input  logic [LANES-1:0][WINDOW_N_W-1:0] in_select_window_n,
    input  logic [LANES-1:0]                 in_select_triangular,
    output logic [LANES-1:0][     WIDTH-1:0] out_sum
);

  // Local sizes
  localparam int HALO = WINDOW_N_MAX;
  localparam int HISTORY = 2 * HALO;
  localparam int EXT = LANES + HISTORY;
  localparam int LEVELS = $clog2(EXT);
  localparam int PREFIX_STAGES = WINDOW_PREFIX_STAGES;
  localparam int SPAN = WINDOW_N_MAX + 1;
  localparam int RECT_STAGE = PREFIX_STAGES;
  localparam int SELECT_STAGE = 2 * PREFIX_STAGES;
  localparam int GROUP_POSITIONS = 8;
  localparam int GROUPS = (EXT + GROUP_POSITIONS - 1) / GROUP_POSITIONS;

  typedef logic [WIDTH-1:0] value_t;
  typedef value_t [EXT-1:0] ext_t;

  // Stage valids. Every group of eight positions has its own copy, so one
  // flop enables about 200 register bits. The synthesis flow keeps every
  // *_replica_q flop apart.
  logic [GROUPS-1:0][SELECT_STAGE+1:0] valid_replica_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_replica_q <= '0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        valid_replica_q[group] <= {valid_replica_q[group][SELECT_STAGE:0], in_valid};
      end
    end
  end

  // History join. The history is reset because lanes before the first block
  // count as zero.
  value_t [HISTORY-1:0] history_q;
  ext_t ext_in;
  ext_t ext_q0;

  assign ext_in = {in_value, history_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (in_valid) begin
      history_q <= ext_in[EXT-1-:HISTORY];
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      ext_q0 <= ext_in;
    end
  end

  // Prefix sum P, then PP, two levels per stage
  ext_t prefix_q[2*PREFIX_STAGES+1];

  assign prefix_q[0] = ext_q0;

  for (genvar stage = 0; stage < 2 * PREFIX_STAGES; stage++) begin : g_prefix
    localparam int FIRST_LEVEL = 2 * (stage % PREFIX_STAGES);

    for (genvar step = 0; step < 2; step++) begin : g_level
      localparam int LEVEL = FIRST_LEVEL + step;
      localparam int DISTANCE = 1 << LEVEL;
      ext_t previous;
      ext_t value;

      if (step == 0) begin : g_first
        assign previous = prefix_q[stage];
      end else begin : g_second
        assign previous = g_level[0].value;
      end

      for (genvar position = 0; position < EXT; position++) begin : g_position
        if (LEVEL < LEVELS && position >= DISTANCE) begin : g_add
          assign value[position] = previous[position] + previous[position-DISTANCE];
        end else begin : g_pass
          assign value[position] = previous[position];
        end
      end
    end

    for (genvar position = 0; position < EXT; position++) begin : g_register
      always_ff @(posedge clk) begin
        if (valid_replica_q[position/GROUP_POSITIONS][stage]) begin
          prefix_q[stage+1][position] <= g_level[1].value[position];
        end
      end
    end
  end

  // Rectangular and triangular selection
  value_t [LANES-1:0] rect_high_q;
  value_t [LANES-1:0] rect_low_q;
  value_t [LANES-1:0] rect_q[2:PREFIX_STAGES];
  value_t [LANES-1:0] rect_s_q;
  value_t [LANES-1:0] high_s_q;
  value_t [LANES-1:0] middle_s_q;
  value_t [LANES-1:0] low_s_q;
  logic [LANES-1:0] triangular_s_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_select
    localparam int GROUP = lane / GROUP_POSITIONS;
    value_t [SPAN-1:0] rect_high_choice;
    value_t [SPAN-1:0] rect_low_choice;
    value_t [SPAN-1:0] high_choice;
    value_t [SPAN-1:0] low_choice;

    for (genvar n = 0; n < SPAN; n++) begin : g_span
      assign rect_high_choice[n] = prefix_q[PREFIX_STAGES][lane+HALO+n];
      assign high_choice[n] = prefix_q[2*PREFIX_STAGES][lane+HALO+n];

      if (lane + HALO - n - 1 >= 0) begin : g_rect_low
        assign rect_low_choice[n] = prefix_q[PREFIX_STAGES][lane+HALO-n-1];
      end else begin : g_rect_zero
        assign rect_low_choice[n] = '0;
      end

      if (lane + HALO - n - 2 >= 0) begin : g_low
        assign low_choice[n] = prefix_q[2*PREFIX_STAGES][lane+HALO-n-2];
      end else begin : g_zero
        assign low_choice[n] = '0;
      end
    end

    // Selection registers
    always_ff @(posedge clk) begin
      if (valid_replica_q[GROUP][RECT_STAGE]) begin
        rect_high_q[lane] <= rect_high_choice[in_rect_window_n[lane]];
        rect_low_q[lane]  <= rect_low_choice[in_rect_window_n[lane]];
      end
      if (valid_replica_q[GROUP][SELECT_STAGE]) begin
        middle_s_q[lane] <= prefix_q[2*PREFIX_STAGES][lane+HALO-1];
        triangular_s_q[lane] <= in_select_triangular[lane];
        high_s_q[lane] <= high_choice[in_select_window_n[lane]];
        low_s_q[lane] <= low_choice[in_select_window_n[lane]];
      end
    end

    // Rectangular sum delay
    always_ff @(posedge clk) begin
      if (valid_replica_q[GROUP][RECT_STAGE+1]) begin
        rect_q[2][lane] <= rect_high_q[lane] - rect_low_q[lane];
      end
      for (int stage = 3; stage <= PREFIX_STAGES; stage++) begin
        if (valid_replica_q[GROUP][RECT_STAGE+stage-1]) begin
          rect_q[stage][lane] <= rect_q[stage-1][lane];
        end
      end
      if (valid_replica_q[GROUP][SELECT_STAGE]) begin
        rect_s_q[lane] <= rect_q[PREFIX_STAGES][lane];
      end
    end

    // Window sum
    always_ff @(posedge clk) begin
      if (valid_replica_q[GROUP][SELECT_STAGE+1]) begin
        out_sum[lane] <= triangular_s_q[lane] ?
            high_s_q[lane] - (middle_s_q[lane] << 1) + low_s_q[lane] : rect_s_q[lane];
      end
    end
  end

endmodule
