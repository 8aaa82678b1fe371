// Window sums over the lane stream of one polarization, one fd_carrier_window_sum
// per value. The window shapes are delayed here once and handed to every value
// at its two selection stages, and each value keeps its own copy of the valid
// pipeline so one flop enables one value's registers. The parent hands in one
// valid per value for the same reason, and the shapes follow the first.
module fd_carrier_window
  import fd_pkg::*;
  import fd_carrier_pkg::*;
#(
    parameter int VALUES = 1,
    parameter int WIDTH  = 8
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic [VALUES-1:0]                           in_valid,
    // Unlocked lanes enter as zero
    input  logic [LANES-1:0][    VALUES-1:0][WIDTH-1:0] in_value,
    input  logic [LANES-1:0][WINDOW_N_W-1:0]            in_window_n,
    input  logic [LANES-1:0]                            in_triangular,
    output logic                                        out_valid,
    output logic [LANES-1:0][    VALUES-1:0][WIDTH-1:0] out_sum
);

  // Local sizes
  localparam int HALO = WINDOW_N_MAX;
  // The stage count of the largest build keeps the latency equal at every size.
  localparam int PREFIX_STAGES = WINDOW_PREFIX_STAGES;
  localparam int SELECT_STAGE = 2 * PREFIX_STAGES;

  typedef struct packed {
    logic [WINDOW_N_W-1:0] window_n;
    logic triangular;
  } shape_t;

  // Stage valids
  logic [SELECT_STAGE+2:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[SELECT_STAGE+1:0], in_valid[0]};
    end
  end

  assign out_valid = valid_q[SELECT_STAGE+2];

  // Shape history join, reset like the value history
  shape_t [HALO-1:0] shape_history_q;
  shape_t [LANES-1:0] shape_in;
  shape_t [LANES+HALO-1:0] shape_ext;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      shape_in[lane] = '{window_n: in_window_n[lane], triangular: in_triangular[lane]};
    end
  end

  assign shape_ext = {shape_in, shape_history_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shape_history_q <= '0;
    end else if (in_valid[0]) begin
      shape_history_q <= shape_ext[LANES+HALO-1-:HALO];
    end
  end

  // Shape delay to the selection stages
  shape_t [LANES-1:0] shape_q[SELECT_STAGE+1];

  always_ff @(posedge clk) begin
    if (in_valid[0]) begin
      shape_q[0] <= shape_ext[LANES-1:0];
    end
  end

  for (genvar stage = 0; stage < SELECT_STAGE; stage++) begin : g_shape
    always_ff @(posedge clk) begin
      if (valid_q[stage]) begin
        shape_q[stage+1] <= shape_q[stage];
      end
    end
  end

  logic [LANES-1:0][WINDOW_N_W-1:0] rect_window_n;
  logic [LANES-1:0][WINDOW_N_W-1:0] select_window_n;
  logic [LANES-1:0] select_triangular;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      rect_window_n[lane] = shape_q[PREFIX_STAGES][lane].window_n;
      select_window_n[lane] = shape_q[SELECT_STAGE][lane].window_n;
      select_triangular[lane] = shape_q[SELECT_STAGE][lane].triangular;
    end
  end

  // Sums per value
  for (genvar item = 0; item < VALUES; item++) begin : g_value
    logic [LANES-1:0][WIDTH-1:0] value;
    logic [LANES-1:0][WIDTH-1:0] sum;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign value[lane] = in_value[lane][item];
      assign out_sum[lane][item] = sum[lane];
    end

    fd_carrier_window_sum #(
        .WIDTH(WIDTH)
    ) u_sum (
        .clk                 (clk),
        .rst_n               (rst_n),
        .in_valid            (in_valid[item]),
        .in_value            (value),
        .in_rect_window_n    (rect_window_n),
        .in_select_window_n  (select_window_n),
        .in_select_triangular(select_triangular),
        .out_sum             (sum)
    );
  end

endmodule
