// Symbol path front of carrier recovery. Each lane counts the references at or
// before it in the delayed block's reference mask and gets the segment between
// the reference before it and the one after it from the phase queue head. The
// phase steps between the block's references also give the frequency error,
// and with the last steps of earlier blocks the pilot turn at each reference.
module fd_carrier_phase
  import fd_pkg::*;
  import fd_carrier_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  in_valid,
    input  logic                                  in_lock,
    input  logic         [        LANES-1:0]      in_ref_mask,
    input  logic         [QUEUE_COUNT_W-1:0]      queue_count,
    input  phase_entry_t [           REFS:0]      queue_head,
    output logic                                  pop_valid,
    output logic         [  REF_COUNT_W-1:0]      pop_count,
    output logic                                  out_valid,
    output segment_t     [        LANES-1:0]      out_segment,
    // Pilot quarter count of the segment that ends at each reference lane
    output logic         [        LANES-1:0][1:0] out_quarter_x,
    output logic         [        LANES-1:0][1:0] out_quarter_y,
    // Pilot phase turned by an eighth of a turn over the 2M + 1 steps to each
    // reference lane
    output logic         [        LANES-1:0]      out_turned_x,
    output logic         [        LANES-1:0]      out_turned_y,
    output logic                                  freq_valid,
    output logic signed  [   FREQ_SUM_W-1:0]      freq_sum
);

  // Local sizes
  localparam int SEGMENTS = REFS + 1;
  localparam int LANE_COUNT_W = $clog2(LANES + 1);
  localparam int LEVELS = $clog2(LANES);
  localparam int PAIR_W = PHASE_W + 1;
  localparam int GROUPS = (SEGMENTS + 3) / 4;
  localparam int GROUP_W = PAIR_W + 2;
  localparam int TOTAL_W = PAIR_W + $clog2(SEGMENTS + 1);
  localparam int TABLE_SIZE = 1 << GAP_W;
  localparam int SIXTEENTH = 1 << (PHASE_W - 4);
  localparam int HISTORY = 2 * AVG_M_MAX;
  localparam int CHAIN = HISTORY + REFS;
  localparam int SPAN_W = PHASE_W + 3;
  localparam int EIGHTH = 1 << (PHASE_W - 3);

  // Spacing reciprocal table
  typedef logic [TABLE_SIZE-1:0][RECIP_W-1:0] recip_table_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [GROUP_W-1:0] group_t;
  typedef logic signed [PHASE_W-1:0] step_t;
  typedef logic signed [SPAN_W-1:0] span_t;

  function automatic recip_table_t recip_table();
    recip_table_t table_value;
    for (int gap = 0; gap < TABLE_SIZE; gap++) begin
      table_value[gap] = spacing_recip(gap);
    end
    return table_value;
  endfunction

  localparam recip_table_t RECIP = recip_table();

  // Pilot quarter count n of a wrapped step, 0 below 3/8 of a turn
  function automatic logic signed [2:0] step_quarters(logic signed [PHASE_W-1:0] delta);
    logic [PHASE_W:0] magnitude;
    logic [2:0] count;
    magnitude = (delta < 0) ? -(PHASE_W + 1)'(delta) : (PHASE_W + 1)'(delta);
    count = 3'((magnitude + (PHASE_W + 1)'(SIXTEENTH)) >> (PHASE_W - 2));
    return (delta < 0) ? -count : count;
  endfunction

  // Step left for interpolation, within 3/8 of a turn. It is exact modulo a
  // turn, so only the low bits of the quarter count matter.
  function automatic logic signed [PHASE_W-1:0] step_rest(logic signed [PHASE_W-1:0] delta);
    logic [1:0] quarters;
    quarters = 2'(step_quarters(delta));
    return delta - {quarters, {(PHASE_W - 2) {1'b0}}};
  endfunction

  // Stage 1 references before lane
  logic valid_q1;
  logic lock_q1;
  logic [LANES-1:0][REF_COUNT_W-1:0] before_q1;
  logic [REF_COUNT_W-1:0] total_q1;
  logic [LANES-1:0][LANE_COUNT_W-1:0] prefix;

  // Reference counts per lane
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      prefix[lane] = LANE_COUNT_W'(in_ref_mask[lane]);
    end
    for (int level = 0; level < LEVELS; level++) begin
      for (int lane = LANES - 1; lane >= (1 << level); lane--) begin
        prefix[lane] = prefix[lane] + prefix[lane-(1<<level)];
      end
    end
  end

  // Stage 1 valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= in_valid;
    end
  end

  // Stage 1 registers
  always_ff @(posedge clk) begin
    if (in_valid) begin
      lock_q1  <= in_lock;
      total_q1 <= REF_COUNT_W'(prefix[LANES-1]);
      for (int lane = 0; lane < LANES; lane++) begin
        before_q1[lane] <= REF_COUNT_W'(prefix[lane]);
      end
    end
  end

  // Stage 2 segments
  logic previous_valid_q;
  phase_entry_t previous_q;
  logic previous_lock_q;
  logic valid_q2;
  logic [LANES-1:0][REF_COUNT_W-1:0] before_q2;
  segment_t [SEGMENTS-1:0] segment_q2;
  pair_t [SEGMENTS-1:0] pair_q2;
  logic [SEGMENTS-1:0][1:0] quarter_x_q2;
  logic [SEGMENTS-1:0][1:0] quarter_y_q2;
  segment_t [SEGMENTS-1:0] segment;
  pair_t [SEGMENTS-1:0] pair;
  logic [SEGMENTS-1:0][1:0] quarter_x;
  logic [SEGMENTS-1:0][1:0] quarter_y;

  // Reference steps of the interval, the last HISTORY before the block first
  step_t [HISTORY-1:0] history_x_q;
  step_t [HISTORY-1:0] history_y_q;
  step_t [CHAIN-1:0] chain_x;
  step_t [CHAIN-1:0] chain_y;
  step_t [CHAIN-1:0] chain_x_q2;
  step_t [CHAIN-1:0] chain_y_q2;
  logic [REFS-1:0][1:0] span_m;
  step_t [SEGMENTS-1:0] block_step_x;
  step_t [SEGMENTS-1:0] block_step_y;
  logic [SEGMENTS-1:0][1:0] block_m;
  logic [REFS-1:0][1:0] span_m_q2;

  // Segment candidates
  always_comb begin
    for (int index = 0; index < SEGMENTS; index++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      // A segment never starts on an end marker.
      phase_entry_t start;
      /* verilator lint_on UNUSEDSIGNAL */
      phase_entry_t stop;
      logic start_exists;
      logic stop_exists;
      logic [INDEX_W-1:0] distance;
      logic signed [PHASE_W-1:0] step_x;
      logic signed [PHASE_W-1:0] step_y;

      start = (index == 0) ? previous_q : queue_head[(index==0)?0 : index-1];
      stop = queue_head[index];
      start_exists = (index == 0) ? previous_valid_q : 1'b1;
      stop_exists = (REF_COUNT_W'(index) < total_q1)
          || ((queue_count > QUEUE_COUNT_W'(index)) && !stop.last);
      distance = stop.position - start.position;
      step_x = stop.phase_x - start.phase_x;
      step_y = stop.phase_y - start.phase_y;

      segment[index] = '0;
      quarter_x[index] = '0;
      quarter_y[index] = '0;
      if (start_exists && stop_exists) begin
        segment[index].base_x = start.phase_x;
        segment[index].base_y = start.phase_y;
        segment[index].delta_x = step_rest(step_x);
        segment[index].delta_y = step_rest(step_y);
        quarter_x[index] = 2'(step_quarters(step_x));
        quarter_y[index] = 2'(step_quarters(step_y));
        segment[index].position = start.position;
        segment[index].gap = (distance > INDEX_W'(TABLE_SIZE - 1)) ? GAP_W'(TABLE_SIZE - 1)
                                                                    : GAP_W'(distance);
      end else if (start_exists) begin
        segment[index].base_x = start.phase_x;
        segment[index].base_y = start.phase_y;
      end else if (stop_exists) begin
        segment[index].base_x = stop.phase_x;
        segment[index].base_y = stop.phase_y;
      end

      // Step to a reference of this block
      block_step_x[index] = '0;
      block_step_y[index] = '0;
      block_m[index] = stop.avg_m;
      if (start_exists && (REF_COUNT_W'(index) < total_q1)) begin
        block_step_x[index] = step_x;
        block_step_y[index] = step_y;
      end

      // Pair ends in this block
      pair[index] = '0;
      if (lock_q1 && start_exists && (REF_COUNT_W'(index) < total_q1)) begin
        pair[index] = PAIR_W'(step_x) + PAIR_W'(step_y);
      end
    end
  end

  // Step chain
  always_comb begin
    for (int step = 0; step < HISTORY; step++) begin
      chain_x[HISTORY-1-step] = history_x_q[step];
      chain_y[HISTORY-1-step] = history_y_q[step];
    end
    for (int index = 0; index < REFS; index++) begin
      chain_x[HISTORY+index] = block_step_x[index];
      chain_y[HISTORY+index] = block_step_y[index];
      span_m[index] = block_m[index];
    end
  end

  // One end marker leaves with the first unlocked block after an interval.
  assign pop_valid = valid_q1;
  assign pop_count = lock_q1 ? total_q1 : REF_COUNT_W'(previous_lock_q);

  // Stage 2 valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2 <= 1'b0;
      previous_valid_q <= 1'b0;
      previous_lock_q <= 1'b0;
    end else begin
      valid_q2 <= valid_q1;
      if (valid_q1) begin
        previous_lock_q <= lock_q1;
        if (!lock_q1) begin
          previous_valid_q <= 1'b0;
        end else if (total_q1 != '0) begin
          previous_valid_q <= 1'b1;
        end
      end
    end
  end

  // Previous reference
  always_ff @(posedge clk) begin
    if (valid_q1 && lock_q1) begin
      for (int count = 1; count <= REFS; count++) begin
        if (total_q1 == REF_COUNT_W'(count)) begin
          previous_q <= queue_head[count-1];
        end
      end
    end
  end

  // Step history, cleared with the previous reference
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_x_q <= '0;
      history_y_q <= '0;
    end else if (valid_q1) begin
      if (!lock_q1) begin
        history_x_q <= '0;
        history_y_q <= '0;
      end else begin
        for (int count = 1; count <= REFS; count++) begin
          if (total_q1 == REF_COUNT_W'(count)) begin
            for (int step = 0; step < HISTORY; step++) begin
              history_x_q[step] <= chain_x[HISTORY+count-1-step];
              history_y_q[step] <= chain_y[HISTORY+count-1-step];
            end
          end
        end
      end
    end
  end

  // Stage 2 registers
  always_ff @(posedge clk) begin
    if (valid_q1) begin
      chain_x_q2 <= chain_x;
      chain_y_q2 <= chain_y;
      span_m_q2 <= span_m;
      before_q2 <= before_q1;
      segment_q2 <= segment;
      pair_q2 <= pair;
      quarter_x_q2 <= quarter_x;
      quarter_y_q2 <= quarter_y;
    end
  end

  // Stage 3 segment and reciprocal
  logic valid_q3;
  group_t [GROUPS-1:0] group_q3;
  segment_t [SEGMENTS-1:0] segment_recip;
  group_t [GROUPS-1:0] group_sum;

  // Segment per lane group
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_sum[group] = '0;
      for (int member = 0; member < 4; member++) begin
        if (4 * group + member < SEGMENTS) begin
          group_sum[group] = group_sum[group] + GROUP_W'(pair_q2[4*group+member]);
        end
      end
    end
  end

  // Pilot turn over the 2M + 1 steps to each reference
  logic [SEGMENTS-1:0] turned_x;
  logic [SEGMENTS-1:0] turned_y;

  always_comb begin
    turned_x = '0;
    turned_y = '0;
    for (int index = 0; index < REFS; index++) begin
      span_t span_x;
      span_t span_y;
      span_x = '0;
      span_y = '0;
      for (int step = 0; step <= HISTORY; step++) begin
        if (step <= 2 * int'(span_m_q2[index])) begin
          span_x = span_x + SPAN_W'(chain_x_q2[HISTORY+index-step]);
          span_y = span_y + SPAN_W'(chain_y_q2[HISTORY+index-step]);
        end
      end
      turned_x[index] = (span_x >= SPAN_W'(EIGHTH)) || (span_x <= -SPAN_W'(EIGHTH));
      turned_y[index] = (span_y >= SPAN_W'(EIGHTH)) || (span_y <= -SPAN_W'(EIGHTH));
    end
  end

  // Reciprocal lookup
  always_comb begin
    segment_recip = segment_q2;
    for (int index = 0; index < SEGMENTS; index++) begin
      segment_recip[index].recip = RECIP[segment_q2[index].gap];
    end
  end

  // Stage 3 valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q3 <= 1'b0;
    end else begin
      valid_q3 <= valid_q2;
    end
  end

  // Stage 3 registers
  always_ff @(posedge clk) begin
    if (valid_q2) begin
      for (int lane = 0; lane < LANES; lane++) begin
        out_segment[lane]   <= segment_recip[0];
        out_quarter_x[lane] <= quarter_x_q2[0];
        out_quarter_y[lane] <= quarter_y_q2[0];
        out_turned_x[lane]  <= turned_x[0];
        out_turned_y[lane]  <= turned_y[0];
        for (int index = 1; index < SEGMENTS; index++) begin
          if (before_q2[lane] == REF_COUNT_W'(index)) begin
            out_segment[lane] <= segment_recip[index];
          end
          // A reference lane ends the segment before its own.
          if (before_q2[lane] == REF_COUNT_W'(index + 1)) begin
            out_quarter_x[lane] <= quarter_x_q2[index];
            out_quarter_y[lane] <= quarter_y_q2[index];
            out_turned_x[lane]  <= turned_x[index];
            out_turned_y[lane]  <= turned_y[index];
          end
        end
      end
      group_q3 <= group_sum;
    end
  end

  assign out_valid = valid_q3;

  // Frequency sum stage. An unlocked block has no pairs, so its sum is 0.
  logic signed [TOTAL_W-1:0] total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_valid <= 1'b0;
    end else begin
      freq_valid <= valid_q3;
    end
  end

  // Phase step total
  always_comb begin
    total = '0;
    for (int group = 0; group < GROUPS; group++) begin
      total = total + TOTAL_W'(group_q3[group]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q3) begin
      freq_sum <= FREQ_SUM_W'(total);
    end
  end

endmodule
