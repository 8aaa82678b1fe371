// Payload ranks of a block, the number of non-payload lanes before each lane,
// and the payload count. The prefix sum has a register after every two adder
// levels, so the count is ready four cycles after the mask at every build size.
module fd_demapper_rank
  import fd_pkg::*;
  import fd_demapper_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic [ LANES-1:0]             in_keep,
    output logic [ LANES-1:0][RANK_W-1:0] out_skip,
    output logic [RANK_W-1:0]             out_count
);

  localparam int LEVELS_PER_STAGE = 2;

  // Prefix type
  typedef logic [LANES-1:0][RANK_W-1:0] prefix_t;

  logic [RANK_LAT-2:0] valid_q;

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[RANK_LAT-3:0], in_valid};
    end
  end

  // Inclusive dropped counts
  prefix_t prefix_q[RANK_LAT-1];

  // Prefix stages
  for (genvar stage = 0; stage < RANK_LAT; stage++) begin : g_stage
    localparam int FIRST_LEVEL = LEVELS_PER_STAGE * stage;
    prefix_t summed;

    always_comb begin
      if (stage == 0) begin
        for (int lane = 0; lane < LANES; lane++) begin
          summed[lane] = RANK_W'(!in_keep[lane]);
        end
      end else begin
        summed = prefix_q[(stage>0)?stage-1 : 0];
      end
      for (int level = FIRST_LEVEL; level < FIRST_LEVEL + LEVELS_PER_STAGE; level++) begin
        if (level < LANE_W) begin
          for (int lane = LANES - 1; lane >= (1 << level); lane--) begin
            summed[lane] = summed[lane] + summed[lane-(1<<level)];
          end
        end
      end
    end

    if (stage < RANK_LAT - 1) begin : g_register
      always_ff @(posedge clk) begin
        if ((stage == 0) ? in_valid : valid_q[(stage>0)?stage-1 : 0]) begin
          prefix_q[stage] <= summed;
        end
      end
    end else begin : g_output
      // Exclusive counts, one lane down
      always_ff @(posedge clk) begin
        if (valid_q[RANK_LAT-2]) begin
          out_skip[0] <= '0;
          for (int lane = 1; lane < LANES; lane++) begin
            out_skip[lane] <= summed[lane-1];
          end
          out_count <= RANK_W'(LANES) - summed[LANES-1];
        end
      end
    end
  end

endmodule
