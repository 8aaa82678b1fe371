// Lane information of carrier recovery's front, carried into the frame of each
// window step. Each of the three shifters is split into bit slices of
// INFO_SLICE_W bits, and every slice has a valid copy of its own, so no valid
// flop enables the whole lane information. The delays between the steps are
// whole, because they have no enable.
module fd_carrier_front_info
  import fd_pkg::*;
  import fd_carrier_pkg::*;
#(
    parameter int METRIC_DELAY = 1,
    parameter int FIRST_DELAY  = 1,
    parameter int SECOND_DELAY = 1,
    parameter int LAST_DELAY   = 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic       [INFO_SLICES-1:0] in_slice_valid,
    input  logic                         in_step_2_valid,
    input  logic                         in_step_3_valid,
    input  lane_info_t [      LANES-1:0] in_info,
    output lane_info_t [      LANES-1:0] out_info_metric,
    output lane_info_t [      LANES-1:0] out_info_1,
    output lane_info_t [      LANES-1:0] out_info_1_20,
    output lane_info_t [      LANES-1:0] out_info_1_product,
    output lane_info_t [      LANES-1:0] out_info_2_41,
    output lane_info_t [      LANES-1:0] out_info_2_product,
    output lane_info_t [      LANES-1:0] out_info_3,
    output lane_info_t [      LANES-1:0] out_info_3_66
);

  localparam int HALO = WINDOW_N_MAX;

  typedef logic [LANES-1:0][INFO_W-1:0] info_bits_t;

  // Slice valid copies of steps 2 and 3
  logic [INFO_SLICES-1:0] step_2_valid_replica_q;
  logic [INFO_SLICES-1:0] step_3_valid_replica_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_2_valid_replica_q <= '0;
      step_3_valid_replica_q <= '0;
    end else begin
      step_2_valid_replica_q <= {INFO_SLICES{in_step_2_valid}};
      step_3_valid_replica_q <= {INFO_SLICES{in_step_3_valid}};
    end
  end

  // Lane information in each frame
  info_bits_t info_0;
  info_bits_t info_1;
  info_bits_t info_1_20;
  info_bits_t info_2;
  info_bits_t info_2_41;
  info_bits_t info_3;
  info_bits_t info_3_66;

  assign info_0 = in_info;

  // Shifters by bit slice
  for (genvar slice = 0; slice < INFO_SLICES; slice++) begin : g_slice
    localparam int LOW = slice * INFO_SLICE_W;
    localparam int WIDTH = (INFO_W - LOW < INFO_SLICE_W) ? INFO_W - LOW : INFO_SLICE_W;

    logic [LANES-1:0][WIDTH-1:0] slice_0;
    logic [LANES-1:0][WIDTH-1:0] slice_1;
    logic [LANES-1:0][WIDTH-1:0] slice_1_20;
    logic [LANES-1:0][WIDTH-1:0] slice_2;
    logic [LANES-1:0][WIDTH-1:0] slice_2_41;
    logic [LANES-1:0][WIDTH-1:0] slice_3;
    /* verilator lint_off UNUSEDSIGNAL */
    // The slices follow the valids of the front's chain
    logic [2:0] shift_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign slice_0[lane] = info_0[lane][LOW+:WIDTH];
      assign info_1[lane][LOW+:WIDTH] = slice_1[lane];
      assign slice_1_20[lane] = info_1_20[lane][LOW+:WIDTH];
      assign info_2[lane][LOW+:WIDTH] = slice_2[lane];
      assign slice_2_41[lane] = info_2_41[lane][LOW+:WIDTH];
      assign info_3[lane][LOW+:WIDTH] = slice_3[lane];
    end

    // Step 1
    fd_carrier_shift #(
        .WIDTH(WIDTH),
        .SHIFT(HALO)
    ) u_shift_1 (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_slice_valid[slice]),
        .in_data  (slice_0),
        .out_valid(shift_valid[0]),
        .out_data (slice_1)
    );

    // Step 2
    fd_carrier_shift #(
        .WIDTH(WIDTH),
        .SHIFT(HALO)
    ) u_shift_2 (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (step_2_valid_replica_q[slice]),
        .in_data  (slice_1_20),
        .out_valid(shift_valid[1]),
        .out_data (slice_2)
    );

    // Step 3
    fd_carrier_shift #(
        .WIDTH(WIDTH),
        .SHIFT(HALO)
    ) u_shift_3 (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (step_3_valid_replica_q[slice]),
        .in_data  (slice_2_41),
        .out_valid(shift_valid[2]),
        .out_data (slice_3)
    );
  end

  // Lane info to window step 2
  fd_carrier_delay #(
      .WIDTH (LANES * INFO_W),
      .CYCLES(FIRST_DELAY)
  ) u_delay_1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (info_1),
      .out_data(info_1_20)
  );

  // Lane info to window step 3
  fd_carrier_delay #(
      .WIDTH (LANES * INFO_W),
      .CYCLES(SECOND_DELAY)
  ) u_delay_2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (info_2),
      .out_data(info_2_41)
  );

  // Lane info to unwrapping
  fd_carrier_delay #(
      .WIDTH (LANES * INFO_W),
      .CYCLES(LAST_DELAY)
  ) u_delay_3 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (info_3),
      .out_data(info_3_66)
  );

  // Lane info to search windows
  fd_carrier_delay #(
      .WIDTH (LANES * INFO_W),
      .CYCLES(METRIC_DELAY)
  ) u_delay_metric (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_info),
      .out_data(out_info_metric)
  );

  // Lane info to ML products
  fd_carrier_delay #(
      .WIDTH (LANES * INFO_W),
      .CYCLES(ML_PRODUCT_LAT)
  ) u_delay_product_1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (info_1_20),
      .out_data(out_info_1_product)
  );

  fd_carrier_delay #(
      .WIDTH (LANES * INFO_W),
      .CYCLES(ML_DECIDE_LAT + ML_PRODUCT_LAT)
  ) u_delay_product_2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (info_2_41),
      .out_data(out_info_2_product)
  );

  // Output assignments
  assign out_info_1 = info_1;
  assign out_info_1_20 = info_1_20;
  assign out_info_2_41 = info_2_41;
  assign out_info_3 = info_3;
  assign out_info_3_66 = info_3_66;

endmodule
