// Frame flywheel and sideband. It finds the lowest hit lane of each pair,
// counts hits and misses at the expected header to lock and unlock, and forms
// the frame index, the per-lane epoch and the two header reports of the block.
module fd_framesync_flywheel
  import fd_pkg::*;
  import fd_framesync_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  offset_result_t [  LANES-1:0] in_result,
    input  flags_t                       in_flags,
    input  logic           [COUNT_W-1:0] in_lock_hits,
    input  logic           [COUNT_W-1:0] in_unlock_misses,
    output frame_tag_t                   frame,
    output fs_status_t                   status
);

  // Local sizes
  localparam int FRAME_BLOCKS_W = INDEX_W - LANE_W;
  localparam int DISTANCE_W = LANE_W + 1;
  localparam int ORIENTATIONS = 4;
  localparam int STRAIGHT = 0;
  localparam int SWAPPED = 1;
  localparam int SAME_X = 2;
  localparam int SAME_Y = 3;

  // Kinds paired per orientation. The header report pairs the X reference (A)
  // with the Y reference (B), and the same-header report the X output (A) with
  // the Y output (B).
  localparam int KIND_A[ORIENTATIONS] = '{KIND_X_ON_X, KIND_X_ON_Y, KIND_X_ON_X, KIND_Y_ON_X};
  localparam int KIND_B[ORIENTATIONS] = '{KIND_Y_ON_Y, KIND_Y_ON_X, KIND_X_ON_Y, KIND_Y_ON_Y};
  localparam bit LAG_LIMITED[ORIENTATIONS] = '{1'b0, 1'b0, 1'b1, 1'b1};

  // Lane and hit types
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic signed [DISTANCE_W-1:0] distance_t;

  typedef struct packed {
    logic found;
    lane_t lane;
    logic [QUADRANT_W-1:0] quadrant;
  } header_hit_t;

  typedef struct packed {
    logic found;
    distance_t distance;
    logic [QUADRANT_W-1:0] quadrant_a;
    logic [QUADRANT_W-1:0] quadrant_b;
  } pair_t;

  // Lane helpers
  function automatic logic [LANES-1:0] lowest_one_hot(input logic [LANES-1:0] bits);
    logic [LANES-1:0] below;
    below = bits;
    for (int span = 1; span < LANES; span = 2 * span) begin
      below = below | (below << span);
    end
    return bits & ~(below << 1);
  endfunction

  function automatic lane_t encode(input logic [LANES-1:0] one_hot);
    lane_t lane;
    lane = '0;
    for (int index = 0; index < LANES; index++) begin
      lane = lane | (one_hot[index] ? lane_t'(index) : '0);
    end
    return lane;
  endfunction

  function automatic distance_t distance(input lane_t lane_a, input lane_t lane_b);
    return distance_t'(lane_b) - distance_t'(lane_a);
  endfunction

  function automatic logic within_lag(input distance_t value);
    return (value >= -distance_t'(SAME_HEADER_LAG)) && (value <= distance_t'(SAME_HEADER_LAG));
  endfunction

  // Hit vectors
  logic [KINDS-1:0][LANES-1:0] hit;
  logic [LANES-1:0] aligned;
  lane_t expected_lane;
  header_hit_t [KINDS-1:0] header_hit;

  // Stage 8 registers
  logic valid_q8;
  header_hit_t [KINDS-1:0] header_hit_q8;
  logic aligned_found_q8;
  lane_t aligned_lane_q8;
  logic expected_aligned_q8;
  flags_t flags_q8;
  logic [COUNT_W-1:0] lock_hits_q8;
  logic [COUNT_W-1:0] unlock_misses_q8;

  // State registers
  logic lock_q;
  logic [COUNT_W-1:0] hit_count_q;
  logic [COUNT_W-1:0] miss_count_q;
  index_t next_index_q;
  logic epoch_q;
  logic newest_q;
  header_hit_t [ORIENTATIONS-1:0] memory_a_q;
  header_hit_t [ORIENTATIONS-1:0] memory_b_q;

  // Next state
  logic lock_d;
  logic [COUNT_W-1:0] hit_count_d;
  logic [COUNT_W-1:0] miss_count_d;
  index_t index;
  logic locked_event;
  logic unlocked_event;
  logic realign;
  logic frame_start;
  lane_t start_lane;
  logic newest_d;
  logic epoch_d;
  logic [LANES-1:0] lane_epoch;
  pair_t [ORIENTATIONS-1:0] pair;
  logic same_header;
  header_hit_t [ORIENTATIONS-1:0] memory_a_d;
  header_hit_t [ORIENTATIONS-1:0] memory_b_d;

  // Hit vectors per pair
  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        hit[kind][lane] = in_result[lane].hit[kind];
      end
    end
  end

  // Aligned hits
  assign aligned = hit[KIND_X_ON_X] & hit[KIND_Y_ON_Y];

  // The expected lane only moves on a search, and the block after a search can
  // never hold the next header, so the lane from one block earlier is safe to use here.
  assign expected_lane = lane_t'(-next_index_q);

  // Lowest hit lane per pair
  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      logic [LANES-1:0] one_hot;
      one_hot = lowest_one_hot(hit[kind]);
      header_hit[kind].found = |hit[kind];
      header_hit[kind].lane = encode(one_hot);
      header_hit[kind].quadrant = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        header_hit[kind].quadrant |= one_hot[lane] ? in_result[lane].quadrant[kind] : '0;
      end
    end
  end

  // Stage 8 valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q8 <= 1'b0;
    end else begin
      valid_q8 <= in_valid;
    end
  end

  // Stage 8 hit registers
  always_ff @(posedge clk) begin
    if (in_valid) begin
      header_hit_q8 <= header_hit;
      aligned_found_q8 <= |aligned;
      aligned_lane_q8 <= encode(lowest_one_hot(aligned));
      expected_aligned_q8 <= aligned[expected_lane];
      flags_q8 <= in_flags;
      lock_hits_q8 <= in_lock_hits;
      unlock_misses_q8 <= in_unlock_misses;
    end
  end

  // Lock and frame state
  always_comb begin
    logic [COUNT_W-1:0] lock_hits;
    logic [COUNT_W-1:0] unlock_misses;
    index_t expected;
    logic expected_here;
    logic expected_hit;
    logic search;

    // Lock thresholds
    lock_hits = (lock_hits_q8 == '0) ? COUNT_W'(1) : lock_hits_q8;
    unlock_misses = (unlock_misses_q8 == '0) ? COUNT_W'(1) : unlock_misses_q8;

    // Expected header lane
    index = next_index_q + (flags_q8.drop ? index_t'(LANES) : '0);
    expected = -index;
    expected_here = expected[INDEX_W-1-:FRAME_BLOCKS_W] == '0;
    expected_hit = expected_here && expected_aligned_q8;

    // Hold by default
    lock_d = lock_q;
    hit_count_d = hit_count_q;
    miss_count_d = miss_count_q;
    locked_event = 1'b0;
    unlocked_event = 1'b0;
    search = 1'b0;
    realign = 1'b0;

    // Lock and unlock counts
    if (lock_q) begin
      if (expected_here) begin
        if (expected_hit) begin
          miss_count_d = '0;
        end else begin
          miss_count_d = miss_count_q + 1'b1;
          if (miss_count_d >= unlock_misses) begin
            lock_d = 1'b0;
            miss_count_d = '0;
            unlocked_event = 1'b1;
          end
        end
      end
    end else begin
      if (hit_count_q == '0) begin
        search = 1'b1;
      end else if (expected_here) begin
        if (expected_hit) begin
          hit_count_d = hit_count_q + 1'b1;
          if (hit_count_d >= lock_hits) begin
            lock_d = 1'b1;
            hit_count_d = '0;
            locked_event = 1'b1;
          end
        end else begin
          hit_count_d = '0;
          search = 1'b1;
        end
      end

      // Realignment on search
      if (search && aligned_found_q8) begin
        realign = 1'b1;
        index = -index_t'(aligned_lane_q8);
        hit_count_d = COUNT_W'(1);
        if (lock_hits == COUNT_W'(1)) begin
          lock_d = 1'b1;
          hit_count_d = '0;
          locked_event = 1'b1;
        end
      end
    end

    // Frame start
    frame_start = realign || expected_here;
    start_lane  = realign ? aligned_lane_q8 : expected[LANE_W-1:0];
  end

  // Epoch per lane
  always_comb begin
    newest_d = flags_q8.commit ? ~newest_q : newest_q;
    epoch_d  = epoch_q;
    lane_epoch  = {LANES{epoch_q}};
    if (epoch_q != newest_d) begin
      if (!lock_d) begin
        lane_epoch = {LANES{newest_d}};
        epoch_d = newest_d;
      end else if (frame_start) begin
        for (int lane = 0; lane < LANES; lane++) begin
          lane_epoch[lane] = (lane_t'(lane) >= start_lane) ? newest_d : epoch_q;
        end
        epoch_d = newest_d;
      end
    end
  end

  // Header pairs per orientation
  always_comb begin
    for (int orientation = 0; orientation < ORIENTATIONS; orientation++) begin
      header_hit_t hit_a;
      header_hit_t hit_b;
      header_hit_t memory_a;
      header_hit_t memory_b;
      distance_t distance_both;
      distance_t distance_memory_b;
      distance_t distance_memory_a;
      logic pair_both;
      logic pair_memory_b;
      logic pair_memory_a;
      hit_a = header_hit_q8[KIND_A[orientation]];
      hit_b = header_hit_q8[KIND_B[orientation]];
      memory_a = memory_a_q[orientation];
      memory_b = memory_b_q[orientation];

      // Pair distances
      distance_both = distance(hit_a.lane, hit_b.lane);
      distance_memory_b = distance(hit_a.lane, memory_b.lane) - distance_t'(LANES);
      distance_memory_a = distance(memory_a.lane, hit_b.lane) + distance_t'(LANES);

      pair_both = hit_a.found && hit_b.found
          && (!LAG_LIMITED[orientation] || within_lag(distance_both));
      pair_memory_b = hit_a.found && memory_b.found && (memory_b.lane > hit_a.lane)
          && (!LAG_LIMITED[orientation] || within_lag(distance_memory_b));
      pair_memory_a = hit_b.found && memory_a.found && (memory_a.lane > hit_b.lane)
          && (!LAG_LIMITED[orientation] || within_lag(distance_memory_a));

      // Pair selection
      pair[orientation] = '0;
      if (pair_both) begin
        pair[orientation].found = 1'b1;
        pair[orientation].distance = distance_both;
        pair[orientation].quadrant_a = hit_a.quadrant;
        pair[orientation].quadrant_b = hit_b.quadrant;
      end else if (pair_memory_b) begin
        pair[orientation].found = 1'b1;
        pair[orientation].distance = distance_memory_b;
        pair[orientation].quadrant_a = hit_a.quadrant;
        pair[orientation].quadrant_b = memory_b.quadrant;
      end else if (pair_memory_a) begin
        pair[orientation].found = 1'b1;
        pair[orientation].distance = distance_memory_a;
        pair[orientation].quadrant_a = memory_a.quadrant;
        pair[orientation].quadrant_b = hit_b.quadrant;
      end

      // Pair memories
      if (pair[orientation].found) begin
        memory_a_d[orientation] = '0;
        memory_b_d[orientation] = '0;
      end else begin
        memory_a_d[orientation] = hit_a.found ? hit_a : '0;
        memory_b_d[orientation] = hit_b.found ? hit_b : '0;
      end
    end
  end

  // A block that also pairs both references, or is locked, never asks for a reload.
  assign same_header = (pair[SAME_X].found || pair[SAME_Y].found)
      && !pair[STRAIGHT].found && !pair[SWAPPED].found && !lock_d;

  // State registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= 1'b0;
      hit_count_q <= '0;
      miss_count_q <= '0;
      next_index_q <= '0;
      epoch_q <= 1'b0;
      newest_q <= 1'b0;
      memory_a_q <= '0;
      memory_b_q <= '0;
    end else if (valid_q8) begin
      lock_q <= lock_d;
      hit_count_q <= hit_count_d;
      miss_count_q <= miss_count_d;
      next_index_q <= index + index_t'(LANES);
      epoch_q <= epoch_d;
      newest_q <= newest_d;
      memory_a_q <= memory_a_d;
      memory_b_q <= memory_b_d;
    end
  end

  // Sideband of the block
  always_ff @(posedge clk) begin
    if (valid_q8) begin
      frame.lock <= lock_d;
      frame.index <= index;
      frame.epoch <= lane_epoch;
      frame.cfg_epoch <= ~newest_q;
    end
  end

  // Header report, straight pair first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status <= '0;
    end else if (valid_q8) begin
      status.same_header <= same_header;
      status.lock <= lock_d;
      status.locked_event <= locked_event;
      status.unlocked_event <= unlocked_event;
      status.header_found <= pair[STRAIGHT].found || pair[SWAPPED].found;
      if (pair[STRAIGHT].found) begin
        status.swap <= 1'b0;
        status.lane_distance <= pair[STRAIGHT].distance;
        status.quadrant_x <= pair[STRAIGHT].quadrant_a;
        status.quadrant_y <= pair[STRAIGHT].quadrant_b;
      end else if (pair[SWAPPED].found) begin
        status.swap <= 1'b1;
        status.lane_distance <= pair[SWAPPED].distance;
        status.quadrant_x <= pair[SWAPPED].quadrant_b;
        status.quadrant_y <= pair[SWAPPED].quadrant_a;
      end
    end
  end

endmodule
