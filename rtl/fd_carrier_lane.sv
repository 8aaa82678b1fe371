// One lane of the carrier recovery pilot stage. It interpolates the lane's
// phase inside its segment and derotates both polarizations by it for the phase search.
module fd_carrier_lane
  import fd_pkg::*;
  import fd_carrier_pkg::*;
(
    input  logic                      clk,
    // Block valid per stage
    input  logic        [        6:0] stage_valid,
    input  segment_t                  in_segment,
    input  logic        [INDEX_W-1:0] in_lane_index,
    input  logic        [PHASE_W-1:0] in_nco_phase,
    // NCO phase lane offset
    input  logic        [PHASE_W-1:0] in_nco_offset,
    input  cplx_t                     in_symbol_x,
    input  cplx_t                     in_symbol_y,
    output cplx_t                     out_symbol_x,
    output cplx_t                     out_symbol_y,
    output logic        [PHASE_W-1:0] out_phase_x,
    output logic        [PHASE_W-1:0] out_phase_y,
    // Return phase into equalizer frame
    output logic        [PHASE_W-1:0] out_return_x,
    output logic        [PHASE_W-1:0] out_return_y
);

  // Local widths
  localparam int DISTANCE_W = INDEX_W;
  localparam int DW_W = PHASE_W + WEIGHT_W + 1;

  // Phases of both polarizations
  typedef struct packed {
    logic [PHASE_W-1:0] x;
    logic [PHASE_W-1:0] y;
  } phase_pair_t;

  // Stage pipelines. Each array starts at the stage that fills it.
  phase_pair_t base_q[4:6];
  logic [PHASE_W-1:0] nco_q[5:9];
  phase_pair_t phase_q[7:9];

  // Stage 4 segment distance
  logic [GAP_W-1:0] distance_q4;
  logic [RECIP_W-1:0] recip_q4;
  logic signed [PHASE_W-1:0] delta_x_q4;
  logic signed [PHASE_W-1:0] delta_y_q4;
  logic [PHASE_W-1:0] nco_phase_q4;
  logic [DISTANCE_W-1:0] distance;

  assign distance = in_lane_index - in_segment.position;

  // Segment distance register
  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      distance_q4 <= (distance > DISTANCE_W'(in_segment.gap)) ? in_segment.gap : GAP_W'(distance);
      recip_q4 <= in_segment.recip;
      delta_x_q4 <= in_segment.delta_x;
      delta_y_q4 <= in_segment.delta_y;
      base_q[4] <= '{x: in_segment.base_x, y: in_segment.base_y};
      nco_phase_q4 <= in_nco_phase;
    end
  end

  // Stage 5 weight, NCO phase
  logic [WEIGHT_W-1:0] weight_q5;
  logic signed [PHASE_W-1:0] delta_x_q5;
  logic signed [PHASE_W-1:0] delta_y_q5;
  /* verilator lint_off UNUSEDSIGNAL */
  // The distance never exceeds the gap, so the weight fits in 17 bits.
  logic [GAP_W+RECIP_W-1:0] weight;
  /* verilator lint_on UNUSEDSIGNAL */

  assign weight = (GAP_W + RECIP_W)'(distance_q4) * (GAP_W + RECIP_W)'(recip_q4);

  // Weight register
  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      weight_q5 <= weight[WEIGHT_W-1:0];
      delta_x_q5 <= delta_x_q4;
      delta_y_q5 <= delta_y_q4;
      nco_q[5] <= nco_phase_q4 + in_nco_offset;
    end
  end

  // Stage 6 step times weight
  logic signed [DW_W-1:0] step_x_q6;
  logic signed [DW_W-1:0] step_y_q6;

  // Step register
  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      step_x_q6 <= DW_W'(delta_x_q5) * $signed({1'b0, weight_q5});
      step_y_q6 <= DW_W'(delta_y_q5) * $signed({1'b0, weight_q5});
    end
  end

  // Stage 7: symbol phase
  /* verilator lint_off UNUSEDSIGNAL */
  // Phase modulo one turn
  logic signed [DW_W-1:0] rounded_x;
  logic signed [DW_W-1:0] rounded_y;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rounded_x = (step_x_q6 + DW_W'(1 << (PHASE_W - 1))) >>> PHASE_W;
  assign rounded_y = (step_y_q6 + DW_W'(1 << (PHASE_W - 1))) >>> PHASE_W;

  // Phase register
  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      phase_q[7] <= '{
          x: base_q[6].x + rounded_x[PHASE_W-1:0],
          y: base_q[6].y + rounded_y[PHASE_W-1:0]
      };
    end
  end

  // Stages 8 and 9 derotation
  cplx_t derotated_x;
  cplx_t derotated_y;

  fd_carrier_derotate u_derotate_x (
      .clk        (clk),
      .stage_valid(stage_valid[5:4]),
      .in_phase   (phase_q[7].x),
      .in_symbol  (in_symbol_x),
      .out_symbol (derotated_x)
  );

  fd_carrier_derotate u_derotate_y (
      .clk        (clk),
      .stage_valid(stage_valid[5:4]),
      .in_phase   (phase_q[7].y),
      .in_symbol  (in_symbol_y),
      .out_symbol (derotated_y)
  );

  // Delay chains
  always_ff @(posedge clk) begin
    for (int stage = 5; stage <= 6; stage++) begin
      if (stage_valid[stage-4]) begin
        base_q[stage] <= base_q[stage-1];
      end
    end
    for (int stage = 6; stage <= 9; stage++) begin
      if (stage_valid[stage-4]) begin
        nco_q[stage] <= nco_q[stage-1];
      end
    end
    for (int stage = 8; stage <= 9; stage++) begin
      if (stage_valid[stage-4]) begin
        phase_q[stage] <= phase_q[stage-1];
      end
    end
  end

  // Stage 10 pilot-derotated symbols
  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      out_symbol_x <= derotated_x;
      out_symbol_y <= derotated_y;
      out_phase_x <= phase_q[9].x;
      out_phase_y <= phase_q[9].y;
      out_return_x <= phase_q[9].x + nco_q[9];
      out_return_y <= phase_q[9].y + nco_q[9];
    end
  end

endmodule
