// Least window sum of the phase search for one lane. A tree of pairwise
// comparisons keeps the lower index on a tie, two levels per stage. With 8 test
// angles only the even indices take part.
module fd_carrier_select
  import fd_pkg::*;
  import fd_carrier_pkg::*;
(
    input  logic                                    clk,
    input  logic        [SELECT_LAT-1:0]            stage_valid,
    input  metric_sum_t [TEST_ANGLES-1:0]           in_sum,
    input  logic                                    in_bps_16,
    output logic        [TEST_ANGLE_W-1:0]          out_angle
);

  // Candidate type
  typedef struct packed {
    logic enable;
    metric_sum_t sum;
    logic [TEST_ANGLE_W-1:0] angle;
  } candidate_t;

  // Strictly lower sum wins
  function automatic candidate_t better(candidate_t left, candidate_t right);
    if (!left.enable) return right;
    if (right.enable && (right.sum < left.sum)) return right;
    return left;
  endfunction

  // Tree levels
  candidate_t [TEST_ANGLES-1:0] candidate;
  candidate_t [TEST_ANGLES/2-1:0] level_0;
  candidate_t [TEST_ANGLES/4-1:0] level_d1;
  candidate_t [TEST_ANGLES/4-1:0] level_q1;
  candidate_t [TEST_ANGLES/8-1:0] level_2;
  /* verilator lint_off UNUSEDSIGNAL */
  // Winner index only
  candidate_t best;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 1 levels 0, 1
  always_comb begin
    for (int angle = 0; angle < TEST_ANGLES; angle++) begin
      candidate[angle] = '{
          enable: in_bps_16 || (angle % 2 == 0),
          sum: in_sum[angle],
          angle: TEST_ANGLE_W'(angle)
      };
    end
    for (int pair = 0; pair < TEST_ANGLES / 2; pair++) begin
      level_0[pair] = better(candidate[2*pair], candidate[2*pair+1]);
    end
    for (int pair = 0; pair < TEST_ANGLES / 4; pair++) begin
      level_d1[pair] = better(level_0[2*pair], level_0[2*pair+1]);
    end
  end

  // Stage 1 register
  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      level_q1 <= level_d1;
    end
  end

  // Stage 2 levels 2, 3
  always_comb begin
    for (int pair = 0; pair < TEST_ANGLES / 8; pair++) begin
      level_2[pair] = better(level_q1[2*pair], level_q1[2*pair+1]);
    end
    best = better(level_2[0], level_2[1]);
  end

  // Output register
  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      out_angle <= best.angle;
    end
  end

endmodule
