// Quarter count of the search offsets of one polarization, which turns the
// products of the first ML stage. It follows the steps between neighbouring
// test angles along the lane stream and restarts only at the start of a lock
// interval. We take it from a segmented prefix scan over the block and add the
// previous block's last count in the final stage.
module fd_carrier_search_count
  import fd_pkg::*;
  import fd_carrier_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic [SEARCH_COUNT_LAT:0]                   stage_valid,
    input  logic [         LANES-1:0]                   in_start,
    input  logic [         LANES-1:0][TEST_ANGLE_W-1:0] in_angle,
    // Combinational, at stage_valid[SEARCH_COUNT_LAT]
    output logic [         LANES-1:0][             1:0] out_count
);

  // Local sizes
  localparam int STAGES = SEARCH_COUNT_LAT;
  localparam int STEP_W = TEST_ANGLE_W + 1;
  // Half quarter turn, 8 indices
  localparam int HALF_QUARTER = TEST_ANGLES / 2;

  // Stage 1 steps, level 0
  logic [TEST_ANGLE_W-1:0] last_angle_q;
  count_scan_t leaf;

  // Steps per lane
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [STEP_W-1:0] delta;
      logic [1:0] step;
      delta = STEP_W'($signed(in_angle[lane])) -
          STEP_W'($signed((lane == 0) ? last_angle_q : in_angle[(lane==0)?0 : lane-1]));
      if (delta < -STEP_W'(HALF_QUARTER)) begin
        step = 2'd1;
      end else if (delta >= STEP_W'(HALF_QUARTER)) begin
        step = 2'd3;
      end else begin
        step = 2'd0;
      end
      leaf[lane] = '{anchor: in_start[lane], sum: in_start[lane] ? 2'd0 : step};
    end
  end

  // Last angle of previous block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_angle_q <= '0;
    end else if (stage_valid[0]) begin
      last_angle_q <= in_angle[LANES-1];
    end
  end

  // Two scan levels per stage
  count_scan_t scan_q[1:STAGES];

  // Stage 1 scan register
  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      scan_q[1] <= count_levels(leaf, 0, 0);
    end
  end

  // Scan stages
  for (genvar stage = 2; stage <= STAGES; stage++) begin : g_scan
    always_ff @(posedge clk) begin
      if (stage_valid[stage-1]) begin
        scan_q[stage] <= count_levels(scan_q[stage-1], 2 * stage - 3, 2 * stage - 2);
      end
    end
  end

  // Previous block carry
  logic [1:0] carry_q;

  // Carry into final stage
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      out_count[lane] = count_with_carry(scan_q[STAGES][lane], carry_q);
    end
  end

  // Carry register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_q <= '0;
    end else if (stage_valid[STAGES]) begin
      carry_q <= out_count[LANES-1];
    end
  end

endmodule
