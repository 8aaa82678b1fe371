// Decision of one lane and polarization for the second ML stage. The symbol is
// turned back by the first stage's offset and decided on the lane's full-scale grid.
module fd_carrier_ml_decide
  import fd_pkg::*;
  import fd_carrier_pkg::*;
(
    input  logic                            clk,
    input  logic        [ML_DECIDE_LAT-1:0] stage_valid,
    input  cplx_t                           in_symbol,
    input  logic        [      PHASE_W-1:0] in_offset,
    input  logic        [              1:0] in_grid,
    output level_pair_t                     out_level
);

  // Stage 1 symbol
  cplx_t symbol_q1;
  logic [1:0] grid_q1;

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      symbol_q1 <= in_symbol;
      grid_q1 <= in_grid;
    end
  end

  // Stages 1 and 2 derotation
  cplx_t turned;
  logic [1:0] grid_q2;

  fd_carrier_derotate u_derotate (
      .clk        (clk),
      .stage_valid(stage_valid[1:0]),
      .in_phase   (in_offset),
      .in_symbol  (symbol_q1),
      .out_symbol (turned)
  );

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      grid_q2 <= grid_q1;
    end
  end

  // Stage 3 turned symbol
  cplx_t turned_q3;
  logic [1:0] grid_q3;

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      turned_q3 <= turned;
      grid_q3 <= grid_q2;
    end
  end

  // Stage 4 level indices
  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      out_level.re <= decision_level(turned_q3.re, grid_q3);
      out_level.im <= decision_level(turned_q3.im, grid_q3);
    end
  end

endmodule
