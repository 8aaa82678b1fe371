// Header, header group and pilot masks of every lane of a block, taken from
// the frame index of lane 0 and the pilot spacing of each lane's copy. A block
// can hold the end of one frame and the start of the next, so we find the
// first pilot lane for both parts and both copies, and each lane picks its
// own. The pilot phase (index - 64) mod S comes from a pipelined
// compare-and-subtract ladder, so no divider is needed.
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

  localparam int STAGES = 5;
  localparam int LADDER_STEPS = 10;
  localparam int LADDER_SPLIT = 5;
  localparam int PILOTS = (LANES + SPACING_MIN - 1) / SPACING_MIN;
  localparam int POS_W = INDEX_W + 2;
  localparam int LADDER_W = INDEX_W + LADDER_STEPS;
  localparam int COPIES = 2;
  localparam int PARTS = 2;
  localparam int GROUP_LEN = 16;

  typedef logic [POS_W-1:0] position_t;

  // Valids
  logic [STAGES-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[STAGES-1];

  // Stage 1: spacing limits
  logic [INDEX_W-1:0] index_1_q;
  logic [LANES-1:0] epoch_1_q;
  position_t [COPIES-1:0] spacing_1_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      index_1_q <= in_index;
      epoch_1_q <= in_epoch;
      for (int copy = 0; copy < COPIES; copy++) begin
        if (in_spacing[copy] < SPACING_W'(SPACING_MIN)) begin
          spacing_1_q[copy] <= POS_W'(SPACING_MIN);
        end else if (in_spacing[copy] > SPACING_W'(SPACING_MAX)) begin
          spacing_1_q[copy] <= POS_W'(SPACING_MAX);
        end else begin
          spacing_1_q[copy] <= POS_W'(in_spacing[copy]);
        end
      end
    end
  end

  // Stage 2: upper ladder steps
  logic [INDEX_W-1:0] index_2_q;
  logic [LANES-1:0] epoch_2_q;
  position_t [COPIES-1:0] spacing_2_q;
  position_t [COPIES-1:0] remainder_2_q;
  position_t [COPIES-1:0] remainder_2;

  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      if (index_1_q > INDEX_W'(HEADER_LEN)) begin
        remainder_2[copy] = POS_W'(index_1_q) - POS_W'(HEADER_LEN);
      end else begin
        remainder_2[copy] = '0;
      end
      for (int step = LADDER_STEPS - 1; step >= LADDER_SPLIT; step--) begin
        if (LADDER_W'(remainder_2[copy]) >= (LADDER_W'(spacing_1_q[copy]) << step)) begin
          remainder_2[copy] = remainder_2[copy] - POS_W'(LADDER_W'(spacing_1_q[copy]) << step);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      index_2_q <= index_1_q;
      epoch_2_q <= epoch_1_q;
      spacing_2_q <= spacing_1_q;
      remainder_2_q <= remainder_2;
    end
  end

  // Stage 3: lower ladder steps and pilot offsets
  logic [INDEX_W-1:0] index_3_q;
  logic [LANES-1:0] epoch_3_q;
  position_t [COPIES-1:0] spacing_3_q;
  position_t [COPIES-1:0] remainder_3_q;
  position_t [COPIES-1:0][PILOTS-1:0] offset_3_q;
  position_t [COPIES-1:0] remainder_3;

  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      remainder_3[copy] = remainder_2_q[copy];
      for (int step = LADDER_SPLIT - 1; step >= 0; step--) begin
        if (LADDER_W'(remainder_3[copy]) >= (LADDER_W'(spacing_2_q[copy]) << step)) begin
          remainder_3[copy] = remainder_3[copy] - POS_W'(LADDER_W'(spacing_2_q[copy]) << step);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      index_3_q <= index_2_q;
      epoch_3_q <= epoch_2_q;
      spacing_3_q <= spacing_2_q;
      remainder_3_q <= remainder_3;
      for (int copy = 0; copy < COPIES; copy++) begin
        for (int pilot = 0; pilot < PILOTS; pilot++) begin
          offset_3_q[copy][pilot] <= POS_W'(pilot) * spacing_2_q[copy];
        end
      end
    end
  end

  // Stage 4: pilot lanes of the current frame (part 0) and the next (part 1)
  logic [INDEX_W-1:0] index_4_q;
  logic [LANES-1:0] epoch_4_q;
  position_t [PARTS-1:0][COPIES-1:0][PILOTS-1:0] pilot_lane_4_q;
  position_t [COPIES-1:0] first_current;
  position_t first_next;

  always_comb begin
    first_next = POS_W'(FRAME_LEN) - POS_W'(index_3_q) + POS_W'(HEADER_LEN);
    for (int copy = 0; copy < COPIES; copy++) begin
      if (index_3_q <= INDEX_W'(HEADER_LEN)) begin
        first_current[copy] = POS_W'(HEADER_LEN) - POS_W'(index_3_q);
      end else if (remainder_3_q[copy] == '0) begin
        first_current[copy] = '0;
      end else begin
        first_current[copy] = spacing_3_q[copy] - remainder_3_q[copy];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      index_4_q <= index_3_q;
      epoch_4_q <= epoch_3_q;
      for (int copy = 0; copy < COPIES; copy++) begin
        for (int pilot = 0; pilot < PILOTS; pilot++) begin
          pilot_lane_4_q[0][copy][pilot] <= first_current[copy] + offset_3_q[copy][pilot];
          pilot_lane_4_q[1][copy][pilot] <= first_next + offset_3_q[copy][pilot];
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

    assign frame_index = {1'b0, index_4_q} + (INDEX_W + 1)'(lane);
    assign next_frame = frame_index[INDEX_W];
    assign header = frame_index[INDEX_W-1:0] < INDEX_W'(HEADER_LEN);
    assign group_end = header && (frame_index[3:0] == 4'(GROUP_LEN - 1));

    always_comb begin
      pilot = 1'b0;
      for (int slot = 0; slot < PILOTS; slot++) begin
        if (pilot_lane_4_q[next_frame][epoch_4_q[lane]][slot] == POS_W'(lane)) begin
          pilot = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[3]) begin
        out_header[lane] <= header;
        out_group_end[lane] <= group_end;
        out_pilot[lane] <= pilot;
      end
    end
  end

endmodule
