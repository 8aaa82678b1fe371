// Window sums over the lane stream of one polarization. Each block is joined
// with the last 2 * WINDOW_N_MAX lanes before it, so the halo of every window
// is at hand for any N. Rectangular sums come from one prefix sum P and
// triangular sums from its prefix PP:
//   rect = P[c + N] - P[c - N - 1]
//   tri  = PP[c + N] - 2 PP[c - 1] + PP[c - N - 2]
// All sums wrap at WIDTH bits, which is exact because every result fits.
module fd_carrier_window
  import fd_pkg::*;
  import fd_carrier_pkg::*;
#(
    parameter int VALUES = 1,
    parameter int WIDTH  = 8
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      in_valid,
    // Unlocked lanes enter as zero
    input  logic [LANES-1:0][VALUES-1:0][  WIDTH-1:0] in_value,
    input  logic [LANES-1:0][WINDOW_N_W-1:0]              in_window_n,
    input  logic [LANES-1:0]                          in_triangular,
    output logic                                      out_valid,
    output logic [LANES-1:0][VALUES-1:0][  WIDTH-1:0] out_sum
);

  // Local sizes
  localparam int HALO = WINDOW_N_MAX;
  localparam int HISTORY = 2 * HALO;
  localparam int EXT = LANES + HISTORY;
  localparam int LEVELS = $clog2(EXT);
  // The stage count of the largest build keeps the latency equal at every size.
  localparam int PREFIX_STAGES = WINDOW_PREFIX_STAGES;
  localparam int SPAN = WINDOW_N_MAX + 1;

  // Lane types
  typedef logic [VALUES-1:0][WIDTH-1:0] lane_value_t;
  typedef lane_value_t [EXT-1:0] ext_t;

  typedef struct packed {
    logic [WINDOW_N_W-1:0] window_n;
    logic triangular;
  } shape_t;

  // Two Kogge-Stone levels
  function automatic ext_t prefix_levels(ext_t value, int first_level);
    ext_t result;
    result = value;
    for (int level = first_level; level < first_level + 2; level++) begin
      if (level < LEVELS) begin
        ext_t previous;
        previous = result;
        for (int position = (1 << level); position < EXT; position++) begin
          for (int item = 0; item < VALUES; item++) begin
            result[position][item] = previous[position][item]
                + previous[position-(1<<level)][item];
          end
        end
      end
    end
    return result;
  endfunction

  // Stage 0 history join. The history is reset because lanes before the first
  // block count as zero.
  logic [PREFIX_STAGES*2+2:0] valid_q;
  lane_value_t [HISTORY-1:0] history_q;
  shape_t [HALO-1:0] shape_history_q;
  ext_t ext_q0;
  shape_t [LANES-1:0] shape_q0;
  shape_t [LANES+HALO-1:0] shape_ext;
  shape_t [LANES-1:0] shape_in;
  ext_t ext_in;

  // Window shape input
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      shape_in[lane] = '{window_n: in_window_n[lane], triangular: in_triangular[lane]};
    end
  end

  assign ext_in = {in_value, history_q};
  assign shape_ext = {shape_in, shape_history_q};

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      for (int lane = 0; lane < HISTORY; lane++) begin
        history_q[lane] <= '0;
      end
      shape_history_q <= '0;
    end else begin
      valid_q <= {valid_q[PREFIX_STAGES*2+1:0], in_valid};
      if (in_valid) begin
        history_q <= ext_in[EXT-1-:HISTORY];
        shape_history_q <= shape_ext[LANES+HALO-1-:HALO];
      end
    end
  end

  // Stage 0 register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      ext_q0 <= ext_in;
      shape_q0 <= shape_ext[LANES-1:0];
    end
  end

  // Prefix sum P
  ext_t prefix_q[PREFIX_STAGES+1];
  shape_t [LANES-1:0] shape_p_q[PREFIX_STAGES+1];

  assign prefix_q[0] = ext_q0;
  assign shape_p_q[0] = shape_q0;

  // Prefix stages
  for (genvar stage = 0; stage < PREFIX_STAGES; stage++) begin : g_prefix
    always_ff @(posedge clk) begin
      if (valid_q[stage]) begin
        prefix_q[stage+1] <= prefix_levels(prefix_q[stage], 2 * stage);
        shape_p_q[stage+1] <= shape_p_q[stage];
      end
    end
  end

  // Rectangular sums from P
  localparam int RECT_STAGE = PREFIX_STAGES;

  // Rectangular selection registers
  lane_value_t [LANES-1:0] rect_high_q;
  lane_value_t [LANES-1:0] rect_low_q;
  lane_value_t [LANES-1:0] rect;
  lane_value_t [LANES-1:0] rect_q[2:PREFIX_STAGES];

  // One selection per lane keeps the processes small for synthesis.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_rect_select
    lane_value_t [SPAN-1:0] high_choice;
    lane_value_t [SPAN-1:0] low_choice;

    for (genvar n = 0; n < SPAN; n++) begin : g_span
      assign high_choice[n] = prefix_q[RECT_STAGE][lane+HALO+n];
      if (lane + HALO - n - 1 >= 0) begin : g_low
        assign low_choice[n] = prefix_q[RECT_STAGE][lane+HALO-n-1];
      end else begin : g_zero
        assign low_choice[n] = '0;
      end
    end

    // Rectangular selection
    always_ff @(posedge clk) begin
      if (valid_q[RECT_STAGE]) begin
        rect_high_q[lane] <= high_choice[shape_p_q[RECT_STAGE][lane].window_n];
        rect_low_q[lane] <= low_choice[shape_p_q[RECT_STAGE][lane].window_n];
      end
    end
  end

  // Rectangular difference
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int item = 0; item < VALUES; item++) begin
        rect[lane][item] = rect_high_q[lane][item] - rect_low_q[lane][item];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[RECT_STAGE+1]) begin
      rect_q[2] <= rect;
    end
  end

  // Rectangular sum delay
  for (genvar stage = 3; stage <= PREFIX_STAGES; stage++) begin : g_rect
    always_ff @(posedge clk) begin
      if (valid_q[RECT_STAGE+stage-1]) begin
        rect_q[stage] <= rect_q[stage-1];
      end
    end
  end

  // Prefix of the prefix, PP
  ext_t double_q[PREFIX_STAGES+1];
  shape_t [LANES-1:0] shape_pp_q[PREFIX_STAGES+1];

  assign double_q[0] = prefix_q[PREFIX_STAGES];
  assign shape_pp_q[0] = shape_p_q[PREFIX_STAGES];

  // Second prefix stages
  for (genvar stage = 0; stage < PREFIX_STAGES; stage++) begin : g_double
    always_ff @(posedge clk) begin
      if (valid_q[PREFIX_STAGES+stage]) begin
        double_q[stage+1] <= prefix_levels(double_q[stage], 2 * stage);
        shape_pp_q[stage+1] <= shape_pp_q[stage];
      end
    end
  end

  // PP term selection, 16:1
  localparam int SELECT_STAGE = 2 * PREFIX_STAGES;

  // Triangular selection registers
  lane_value_t [LANES-1:0] high_s_q;
  lane_value_t [LANES-1:0] middle_s_q;
  lane_value_t [LANES-1:0] low_s_q;
  lane_value_t [LANES-1:0] rect_s_q;
  logic [LANES-1:0] triangular_s_q;

  // Triangular selection per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_double_select
    lane_value_t [SPAN-1:0] high_choice;
    lane_value_t [SPAN-1:0] low_choice;

    for (genvar n = 0; n < SPAN; n++) begin : g_span
      assign high_choice[n] = double_q[PREFIX_STAGES][lane+HALO+n];
      if (lane + HALO - n - 2 >= 0) begin : g_low
        assign low_choice[n] = double_q[PREFIX_STAGES][lane+HALO-n-2];
      end else begin : g_zero
        assign low_choice[n] = '0;
      end
    end

    // Triangular selection register
    always_ff @(posedge clk) begin
      if (valid_q[SELECT_STAGE]) begin
        middle_s_q[lane] <= double_q[PREFIX_STAGES][lane+HALO-1];
        triangular_s_q[lane] <= shape_pp_q[PREFIX_STAGES][lane].triangular;
        high_s_q[lane] <= high_choice[shape_pp_q[PREFIX_STAGES][lane].window_n];
        low_s_q[lane] <= low_choice[shape_pp_q[PREFIX_STAGES][lane].window_n];
      end
    end
  end

  // Triangular sum
  always_ff @(posedge clk) begin
    if (valid_q[SELECT_STAGE]) begin
      rect_s_q <= rect_q[PREFIX_STAGES];
    end
  end

  // Window sums
  for (genvar lane = 0; lane < LANES; lane++) begin : g_sum
    always_ff @(posedge clk) begin
      if (valid_q[SELECT_STAGE+1]) begin
        for (int item = 0; item < VALUES; item++) begin
          out_sum[lane][item] <= triangular_s_q[lane] ?
              high_s_q[lane][item] - (middle_s_q[lane][item] << 1) + low_s_q[lane][item]
              : rect_s_q[lane][item];
        end
      end
    end
  end

  // Output assignments
  assign out_valid = valid_q[SELECT_STAGE+2];

endmodule
