// Quarter-turn unwrapping of one polarization. Each lane's offset is folded
// into a quarter turn, and the count of quarter turns follows the steps between
// neighbouring lanes, restarting at every reference, at the start of a lock or
// reference interval and, in blind mode, at the first header symbol's anchor
// angle. At a reference the count is compared with the pilot quarter count,
// and a correction is reported as a slip only when the pilot phase itself
// turned over the averaging span.
// The count and the crossing point of a correction come from segmented prefix
// scans, with the previous block's state carried in at the end. The blind
// phase advances are summed on either side of the realignment point.
module fd_carrier_unwrap
  import fd_pkg::*;
  import fd_carrier_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  in_valid,
    // Lock or reference interval first lane
    input  logic        [LANES-1:0]               in_start,
    input  logic        [LANES-1:0]               in_reference,
    // Reference whose check is suspended
    input  logic        [LANES-1:0]               in_unchecked,
    // Pilot quarter count at a reference, and the half nearer the next reference
    input  logic        [LANES-1:0][1:0]          in_quarter,
    input  logic        [LANES-1:0]               in_half,
    // Pilot phase turned over the averaging span, so a correction is a slip
    input  logic        [LANES-1:0]               in_turned,
    // Locked blind lane
    input  logic        [LANES-1:0]               in_blind,
    // Blind anchor and its angle
    input  logic        [LANES-1:0]               in_anchor,
    input  logic        [PHASE_W-1:0]             in_anchor_angle,
    input  logic        [LANES-1:0][PHASE_W-1:0]  in_offset,
    output logic                                  out_valid,
    output logic        [POSITION_W-1:0]          out_position,
    // Offset, 16384 c + r
    output logic        [LANES-1:0][PHASE_W-1:0]  out_offset,
    output logic        [LANES-1:0][1:0]          out_count,
    output logic        [LANES-1:0]               out_correction,
    output logic        [LANES-1:0]               out_slip,
    output logic        [LANES-1:0][1:0]          out_turns,
    output logic        [LANES-1:0][POSITION_W-1:0] out_crossing,
    // Blind advances of the lanes before and from the realignment point
    output logic signed [ADVANCE_SUM_W-1:0]       out_advance_low,
    output logic signed [ADVANCE_SUM_W-1:0]       out_advance_high
);

  // Local widths
  localparam int FOLD_W = PHASE_W - 2;
  localparam int STEP_W = FOLD_W + 1;
  localparam int LEVELS = LANE_W;
  localparam int SCAN_STAGES = UNWRAP_SCAN_STAGES;
  localparam int COUNT_STAGE = 1 + SCAN_STAGES;
  localparam int LAST_STAGE = UNWRAP_LAT;
  localparam int VALUES = 4;
  localparam int TREE_LAT = adder_tree_latency(LANES);

  // Scan types
  typedef logic signed [FOLD_W-1:0] fold_t;

  typedef struct packed {
    logic anchor;
    logic found;
    logic [LANE_W-1:0] lane;
  } last_item_t;

  typedef last_item_t [VALUES-1:0][LANES-1:0] last_scan_t;

  typedef struct packed {
    logic valid;
    logic [POSITION_W-1:0] position;
  } last_t;

  // Scan operators
  function automatic last_item_t last_combine(last_item_t left, last_item_t right);
    last_combine.anchor = left.anchor || right.anchor;
    last_combine.found = right.found || (!right.anchor && left.found);
    last_combine.lane = right.found ? right.lane : left.lane;
  endfunction

  // Two scan levels per stage. Levels past the build size are plain delays.
  function automatic last_scan_t last_levels(last_scan_t value, int first_level);
    last_scan_t result;
    result = value;
    for (int level = first_level; level < first_level + 2; level++) begin
      if (level < LEVELS) begin
        last_scan_t previous;
        previous = result;
        for (int item = 0; item < VALUES; item++) begin
          for (int lane = (1 << level); lane < LANES; lane++) begin
            result[item][lane] = last_combine(previous[item][lane-(1<<level)],
                                              previous[item][lane]);
          end
        end
      end
    end
    return result;
  endfunction

  // Valid of each stage
  logic [LAST_STAGE:1] valid_q;

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LAST_STAGE-1:1], in_valid};
    end
  end

  assign out_valid = valid_q[LAST_STAGE];

  // Stage 1 folds, steps, anchors
  fold_t last_fold_q;
  logic [POSITION_W-1:0] position_q;
  fold_t [LANES-1:0] fold_q1;
  logic [LANES-1:0][1:0] step_q1;
  logic [LANES-1:0] anchor_q1;
  logic [LANES-1:0] header_q1;
  logic [1:0] header_count_q1;
  logic [LANES-1:0] check_q1;
  logic [LANES-1:0][1:0] quarter_q1;
  logic [LANES-1:0] half_q1;
  logic [LANES-1:0] turned_q1;
  logic [POSITION_W-1:0] position_q1;
  fold_t [LANES-1:0] fold;
  logic [LANES-1:0][1:0] step;
  logic [LANES-1:0] anchor;
  logic last_blind_q;
  logic [1:0][LANES-1:0][ADVANCE_W-1:0] advance;
  fold_t header_fold;
  /* verilator lint_off UNUSEDSIGNAL */
  // Anchor quarter turns only
  logic [PHASE_W-1:0] header_turns;
  /* verilator lint_on UNUSEDSIGNAL */

  // Header anchor fold
  always_comb begin
    header_fold = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      header_fold |= in_anchor[lane] ? fold[lane] : '0;
    end
    header_turns = in_anchor_angle - PHASE_W'(header_fold) + PHASE_W'(1 << (FOLD_W - 1));
  end

  // Folds, steps and blind advances per lane
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [STEP_W-1:0] delta;
      logic previous_blind;
      fold[lane] = fold_t'(in_offset[lane][FOLD_W-1:0]);
      delta = STEP_W'(fold[lane]) - STEP_W'((lane == 0) ? last_fold_q : fold[(lane==0)?0 : lane-1]);
      if (delta < -STEP_W'(1 << (FOLD_W - 1))) begin
        step[lane] = 2'd1;
      end else if (delta >= STEP_W'(1 << (FOLD_W - 1))) begin
        step[lane] = 2'd3;
      end else begin
        step[lane] = 2'd0;
      end
      anchor[lane] = in_reference[lane] || in_start[lane] || in_anchor[lane];

      // Only a blind lane after a blind lane of its lock interval advances. The
      // step taken by the count is a quarter turn, so the advance is the step
      // modulo a quarter turn, its low bits.
      previous_blind = (lane == 0) ? last_blind_q : in_blind[(lane==0)?0 : lane-1];
      advance[0][lane] = '0;
      advance[1][lane] = '0;
      if (in_blind[lane] && previous_blind && !in_start[lane]) begin
        advance[(lane < ADVANCE_SPLIT) ? 0 : 1][lane] = ADVANCE_W'(delta);
      end
    end
  end

  // Last fold of previous block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_fold_q <= '0;
      position_q <= '0;
    end else if (in_valid) begin
      last_fold_q <= fold[LANES-1];
      position_q <= position_q + POSITION_W'(LANES);
    end
  end

  // Last lane blind flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_blind_q <= 1'b0;
    end else if (in_valid) begin
      last_blind_q <= in_blind[LANES-1];
    end
  end

  // Blind advance sums, split at the realignment point
  /* verilator lint_off UNUSEDSIGNAL */
  // The sums are delayed by a fixed count of cycles
  logic advance_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0][ADVANCE_SUM_W-1:0] advance_sum;

  fd_adder_tree #(
      .COLUMNS(2),
      .N      (LANES),
      .IN_W   (ADVANCE_W),
      .SIGNED (1'b1)
  ) u_advance (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (advance),
      .out_valid(advance_valid),
      .out_sum  (advance_sum)
  );

  // Advance sums to the output stage
  fd_carrier_delay #(
      .WIDTH (2 * ADVANCE_SUM_W),
      .CYCLES(LAST_STAGE - TREE_LAT)
  ) u_advance_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({advance_sum[0], advance_sum[1]}),
      .out_data({out_advance_low, out_advance_high})
  );

  // Stage 1 registers
  always_ff @(posedge clk) begin
    if (in_valid) begin
      fold_q1 <= fold;
      step_q1 <= step;
      anchor_q1 <= anchor;
      header_q1 <= in_anchor;
      header_count_q1 <= header_turns[PHASE_W-1-:2];
      check_q1 <= in_reference & ~in_start & ~in_unchecked;
      quarter_q1 <= in_quarter;
      half_q1 <= in_half;
      turned_q1 <= in_turned;
      position_q1 <= position_q;
    end
  end

  // Counts since last anchor
  typedef struct packed {
    fold_t [LANES-1:0] fold;
    logic [LANES-1:0][1:0] step;
    logic [LANES-1:0] anchor;
    logic [LANES-1:0] check;
    logic [LANES-1:0][1:0] quarter;
    logic [LANES-1:0] half;
    logic [LANES-1:0] turned;
    logic [POSITION_W-1:0] position;
  } count_side_t;

  // Count scan registers
  count_scan_t count_scan_q[SCAN_STAGES+1];
  count_side_t count_side_q[SCAN_STAGES+1];

  // Count scan input
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      count_scan_q[0][lane] = '{
          anchor: anchor_q1[lane],
          sum: header_q1[lane] ? header_count_q1 : (anchor_q1[lane] ? 2'd0 : step_q1[lane])
      };
    end
    count_side_q[0] = '{
        fold: fold_q1,
        step: step_q1,
        anchor: anchor_q1,
        check: check_q1,
        quarter: quarter_q1,
        half: half_q1,
        turned: turned_q1,
        position: position_q1
    };
  end

  // Count scan stages
  for (genvar stage = 0; stage < SCAN_STAGES; stage++) begin : g_count
    always_ff @(posedge clk) begin
      if (valid_q[stage+1]) begin
        count_scan_q[stage+1] <= count_levels(count_scan_q[stage], 2 * stage, 2 * stage + 1);
        count_side_q[stage+1] <= count_side_q[stage];
      end
    end
  end

  // Previous block carry
  logic [1:0] carry_count_q;
  logic [LANES-1:0][1:0] count;
  logic [LANES-1:0][1:0] turns;
  count_side_t side;

  assign side = count_side_q[SCAN_STAGES];

  // Counts with carry
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      count[lane] = count_with_carry(count_scan_q[SCAN_STAGES][lane], carry_count_q);
    end
    // A reference is first counted as if it were no anchor.
    for (int lane = 0; lane < LANES; lane++) begin
      turns[lane] = ((lane == 0) ? carry_count_q : count[(lane==0)?0 : lane-1]) + side.step[lane];
    end
  end

  // Count carry register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_count_q <= '0;
    end else if (valid_q[COUNT_STAGE]) begin
      carry_count_q <= count[LANES-1];
    end
  end

  // Count stage registers
  logic [LANES-1:0][1:0] count_c_q;
  logic [LANES-1:0][1:0] turns_c_q;
  count_side_t side_c_q;

  always_ff @(posedge clk) begin
    if (valid_q[COUNT_STAGE]) begin
      count_c_q <= count;
      turns_c_q <= turns;
      side_c_q  <= side;
    end
  end

  // Last lane since the anchor that differs from each count. For a count of 0
  // a lane in the half nearer the earlier reference also differs.
  last_scan_t last_scan_q[SCAN_STAGES+1];
  logic [LANES-1:0][1:0] count_l_q[SCAN_STAGES+1];
  logic [LANES-1:0][1:0] turns_l_q[SCAN_STAGES+1];
  count_side_t side_l_q[SCAN_STAGES+1];

  // Crossing scan input
  always_comb begin
    for (int item = 0; item < VALUES; item++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        last_scan_q[0][item][lane] = '{
            anchor: side_c_q.anchor[lane],
            found: (count_c_q[lane] != 2'(item)) || ((item == 0) && !side_c_q.half[lane]),
            lane: LANE_W'(lane)
        };
      end
    end
    count_l_q[0] = count_c_q;
    turns_l_q[0] = turns_c_q;
    side_l_q[0] = side_c_q;
  end

  // Crossing scan stages
  for (genvar stage = 0; stage < SCAN_STAGES; stage++) begin : g_last
    always_ff @(posedge clk) begin
      if (valid_q[COUNT_STAGE+1+stage]) begin
        last_scan_q[stage+1] <= last_levels(last_scan_q[stage], 2 * stage);
        count_l_q[stage+1] <= count_l_q[stage];
        turns_l_q[stage+1] <= turns_l_q[stage];
        side_l_q[stage+1] <= side_l_q[stage];
      end
    end
  end

  // Crossing points with carry
  last_t [VALUES-1:0] carry_last_q;
  last_t [VALUES-1:0][LANES-1:0] last;
  /* verilator lint_off UNUSEDSIGNAL */
  // Steps and anchors unused here
  count_side_t side_o;
  /* verilator lint_on UNUSEDSIGNAL */

  assign side_o = side_l_q[SCAN_STAGES];

  // Crossing points with carry
  always_comb begin
    for (int item = 0; item < VALUES; item++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        last_item_t scan;
        scan = last_scan_q[SCAN_STAGES][item][lane];
        if (scan.found) begin
          last[item][lane] = '{valid: 1'b1, position: side_o.position + POSITION_W'(scan.lane)};
        end else if (scan.anchor) begin
          last[item][lane] = '0;
        end else begin
          last[item][lane] = carry_last_q[item];
        end
      end
    end
  end

  // Crossing carry register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_last_q <= '0;
    end else if (valid_q[LAST_STAGE-1]) begin
      for (int item = 0; item < VALUES; item++) begin
        carry_last_q[item] <= last[item][LANES-1];
      end
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    if (valid_q[LAST_STAGE-1]) begin
      out_position <= side_o.position;
      for (int lane = 0; lane < LANES; lane++) begin
        logic [1:0] running;
        logic [1:0] lane_turns;
        logic [1:0] lane_count;
        /* verilator lint_off UNUSEDSIGNAL */
        // The anchor always differs, so a correction always finds its change.
        last_t previous_change;
        /* verilator lint_on UNUSEDSIGNAL */
        running = turns_l_q[SCAN_STAGES][lane];
        lane_turns = running - side_o.quarter[lane];
        previous_change = '0;
        for (int item = 0; item < VALUES; item++) begin
          if (running == 2'(item)) begin
            previous_change = (lane == 0) ? carry_last_q[item] : last[item][(lane==0)?0 : lane-1];
          end
        end
        // A checked reference takes its running count less the pilot step
        // here, and the restart applies only to the next lane.
        lane_count = side_o.check[lane] ? lane_turns : count_l_q[SCAN_STAGES][lane];
        out_offset[lane] <= {lane_count, {FOLD_W{1'b0}}} + PHASE_W'(side_o.fold[lane]);
        out_count[lane] <= lane_count;
        out_turns[lane] <= lane_turns;
        out_correction[lane] <= side_o.check[lane] && (lane_turns != 2'd0);
        out_slip[lane] <= side_o.check[lane] && (lane_turns != 2'd0) && side_o.turned[lane];
        out_crossing[lane] <= previous_change.position + POSITION_W'(1);
      end
    end
  end

endmodule
