// One slip record against the block being read. The record's crossing point
// and reference position are first made relative to the block and reduced to
// two lane bounds, so that each lane compares only small values with its own
// constant number.
module fd_carrier_back_record
  import fd_pkg::*;
  import fd_carrier_pkg::*;
(
    input  logic                               clk,
    input  logic                               in_enable,
    input  logic                               in_valid,
    input  back_record_t                       in_record,
    input  logic         [POSITION_W-1:0]      in_block_position,
    output logic         [     LANES-1:0][1:0] out_turns
);

  localparam int HALF = 1 << (POSITION_W - 1);
  localparam int BOUND_W = $clog2(LANES + 1);

  // Lanes from a bound upwards, or below it
  typedef struct packed {
    logic below;
    logic [BOUND_W-1:0] bound;
  } lane_bound_t;

  function automatic logic [BOUND_W-1:0] clamp(logic [POSITION_W-1:0] value);
    return (value > POSITION_W'(LANES)) ? BOUND_W'(LANES) : BOUND_W'(value);
  endfunction

  // Relative positions
  logic [POSITION_W-1:0] crossing;
  logic [POSITION_W-1:0] reference;
  lane_bound_t first_d;
  lane_bound_t last_d;

  assign crossing  = in_record.crossing - in_block_position;
  assign reference = in_record.ref_position - in_block_position;

  // A lane is not before the crossing point when it lies less than half the
  // position range after it, and not after the reference likewise.
  always_comb begin
    if (crossing <= POSITION_W'(HALF)) begin
      first_d = '{below: 1'b0, bound: clamp(crossing)};
    end else begin
      first_d = '{below: 1'b1, bound: clamp(crossing - POSITION_W'(HALF))};
    end
    if (reference < POSITION_W'(HALF)) begin
      last_d = '{below: 1'b1, bound: clamp(reference + POSITION_W'(1))};
    end else begin
      last_d = '{below: 1'b0, bound: clamp(reference - POSITION_W'(HALF - 1))};
    end
  end

  // Bound registers
  logic valid_q;
  logic [1:0] turns_q;
  lane_bound_t first_q;
  lane_bound_t last_q;

  always_ff @(posedge clk) begin
    if (in_enable) begin
      valid_q <= in_valid;
      turns_q <= in_record.turns;
      first_q <= first_d;
      last_q  <= last_d;
    end
  end

  // Lane masks
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic after_first;
    logic before_last;

    assign after_first = first_q.below ? (BOUND_W'(lane) < first_q.bound)
                                       : (BOUND_W'(lane) >= first_q.bound);
    assign before_last = last_q.below ? (BOUND_W'(lane) < last_q.bound)
                                      : (BOUND_W'(lane) >= last_q.bound);
    assign out_turns[lane] = (valid_q && after_first && before_last) ? turns_q : 2'd0;
  end

endmodule
