// Header, header group and pilot masks of every lane of a block, from the frame
// index of lane 0 and the pilot spacing of each lane's copy. A block can hold
// the end of one frame and the start of the next, so we find the first pilot
// lane for both parts and both copies and let each lane pick its own. The pilot
// phase (index - 64) mod S comes from a pipelined compare-and-subtract ladder,
// so no divider is needed.
module fd_frame_mask
  import fd_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  logic [INDEX_W-1:0]                in_index,
    input  logic [  LANES-1:0]                in_epoch,
    input  logic [        1:0][SPACING_W-1:0] in_spacing,
    output logic                              out_valid,
    output logic [  LANES-1:0]                out_header,
    output logic [  LANES-1:0]                out_group_end,
    output logic [  LANES-1:0]                out_pilot
);

  // Local sizes
  localparam int STAGES = 5;
  localparam int LADDER_STEPS = 10;
  localparam int LADDER_SPLIT = 5;
  localparam int PILOTS = (LANES + SPACING_MIN - 1) / SPACING_MIN;
  localparam int POS_W = INDEX_W + 2;
  localparam int LADDER_W = INDEX_W + LADDER_STEPS;
  localparam int COPIES = 2;
  localparam int PARTS = 2;
  localparam int GROUP_LEN = 16;
  localparam int SPACING_STAGES = 3;

  typedef logic [POS_W-1:0] position_t;

  // Stage valids
  logic [STAGES-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[STAGES-1];

  // Lane 0 index and epochs of each stage, and the spacing limits of stages 1 to 3
  logic [STAGES-1:1][INDEX_W-1:0] index_q;
  logic [STAGES-1:1][LANES-1:0] epoch_q;
  position_t [SPACING_STAGES:1][COPIES-1:0] spacing_q;
  logic [STAGES-1:1] stage_load;

  assign stage_load = {valid_q[STAGES-3:0], in_valid};

  // Stage 1 register
  always_ff @(posedge clk) begin
    if (stage_load[1]) begin
      index_q[1] <= in_index;
      epoch_q[1] <= in_epoch;
      for (int copy = 0; copy < COPIES; copy++) begin
        if (in_spacing[copy] < SPACING_W'(SPACING_MIN)) begin
          spacing_q[1][copy] <= POS_W'(SPACING_MIN);
        end else if (in_spacing[copy] > SPACING_W'(SPACING_MAX)) begin
          spacing_q[1][copy] <= POS_W'(SPACING_MAX);
        end else begin
          spacing_q[1][copy] <= POS_W'(in_spacing[copy]);
        end
      end
    end
  end

  // Stage copies
  always_ff @(posedge clk) begin
    for (int stage = 2; stage < STAGES; stage++) begin
      if (stage_load[stage]) begin
        index_q[stage] <= index_q[stage-1];
        epoch_q[stage] <= epoch_q[stage-1];
      end
    end
    for (int stage = 2; stage <= SPACING_STAGES; stage++) begin
      if (stage_load[stage]) begin
        spacing_q[stage] <= spacing_q[stage-1];
      end
    end
  end

  // Stage 2: upper ladder steps
  position_t [COPIES-1:0] remainder_q2;
  position_t [COPIES-1:0] remainder_d2;

  // Ladder, first steps
  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      if (index_q[1] > INDEX_W'(HEADER_LEN)) begin
        remainder_d2[copy] = POS_W'(index_q[1]) - POS_W'(HEADER_LEN);
      end else begin
        remainder_d2[copy] = '0;
      end
      for (int step = LADDER_STEPS - 1; step >= LADDER_SPLIT; step--) begin
        if (LADDER_W'(remainder_d2[copy]) >= (LADDER_W'(spacing_q[1][copy]) << step)) begin
          remainder_d2[copy] = remainder_d2[copy] - POS_W'(LADDER_W'(spacing_q[1][copy]) << step);
        end
      end
    end
  end

  // Stage 2 register
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      remainder_q2 <= remainder_d2;
    end
  end

  // Stage 3 ladder and offsets
  position_t [COPIES-1:0] remainder_q3;
  position_t [COPIES-1:0][PILOTS-1:0] offset_q3;
  position_t [COPIES-1:0] remainder_d3;

  // Ladder, last steps
  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      remainder_d3[copy] = remainder_q2[copy];
      for (int step = LADDER_SPLIT - 1; step >= 0; step--) begin
        if (LADDER_W'(remainder_d3[copy]) >= (LADDER_W'(spacing_q[2][copy]) << step)) begin
          remainder_d3[copy] = remainder_d3[copy] - POS_W'(LADDER_W'(spacing_q[2][copy]) << step);
        end
      end
    end
  end

  // Stage 3 register
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      remainder_q3 <= remainder_d3;
      for (int copy = 0; copy < COPIES; copy++) begin
        for (int pilot = 0; pilot < PILOTS; pilot++) begin
          offset_q3[copy][pilot] <= POS_W'(pilot) * spacing_q[2][copy];
        end
      end
    end
  end

  // Stage 4 pilot lanes
  position_t [PARTS-1:0][COPIES-1:0][PILOTS-1:0] pilot_lane_q4;
  position_t [COPIES-1:0] first_current;
  position_t first_following;

  // First pilot lanes
  always_comb begin
    first_following = POS_W'(FRAME_LEN) - POS_W'(index_q[3]) + POS_W'(HEADER_LEN);
    for (int copy = 0; copy < COPIES; copy++) begin
      if (index_q[3] <= INDEX_W'(HEADER_LEN)) begin
        first_current[copy] = POS_W'(HEADER_LEN) - POS_W'(index_q[3]);
      end else if (remainder_q3[copy] == '0) begin
        first_current[copy] = '0;
      end else begin
        first_current[copy] = spacing_q[3][copy] - remainder_q3[copy];
      end
    end
  end

  // Stage 4 register
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        for (int pilot = 0; pilot < PILOTS; pilot++) begin
          pilot_lane_q4[0][copy][pilot] <= first_current[copy] + offset_q3[copy][pilot];
          pilot_lane_q4[1][copy][pilot] <= first_following + offset_q3[copy][pilot];
        end
      end
    end
  end

  // Stage 5: lane masks
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [INDEX_W:0] frame_index;
    logic next_frame;
    logic header;
    logic group_end;
    logic pilot;

    // Frame index per lane
    assign frame_index = {1'b0, index_q[4]} + (INDEX_W + 1)'(lane);
    assign next_frame = frame_index[INDEX_W];
    assign header = frame_index[INDEX_W-1:0] < INDEX_W'(HEADER_LEN);
    assign group_end = header && (frame_index[3:0] == 4'(GROUP_LEN - 1));

    // Lane masks
    always_comb begin
      pilot = 1'b0;
      for (int slot = 0; slot < PILOTS; slot++) begin
        if (pilot_lane_q4[next_frame][epoch_q[4][lane]][slot] == POS_W'(lane)) begin
          pilot = 1'b1;
        end
      end
    end

    // Output register
    always_ff @(posedge clk) begin
      if (valid_q[3]) begin
        out_header[lane] <= header;
        out_group_end[lane] <= group_end;
        out_pilot[lane] <= pilot;
      end
    end
  end

endmodule
