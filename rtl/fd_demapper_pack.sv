// Payload compaction and packing. The payload symbols of a block move in one
// log-depth network from the upper half of a double-width vector down to the
// packing offset, behind the symbols the buffer already holds. The merge stage
// then sends a full word, or a partial one on a flush, and keeps the rest.
// Consecutive payload symbols are neighbours in the packed stream, so the merge
// stage also decodes the blind quadrant of each symbol against the lane before it.
module fd_demapper_pack
  import fd_pkg::*;
  import fd_demapper_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                in_valid,
    input  logic       [ LANES-1:0]             in_keep,
    input  logic       [ LANES-1:0][RANK_W-1:0] in_skip,
    input  logic       [RANK_W-1:0]             in_count,
    input  payload_t   [ LANES-1:0]             in_payload,
    input  logic                                in_flush,
    input  logic                                in_unlocked,
    input  logic                                in_drop,
    output logic                                out_valid,
    output llr_block_t                          out_llr,
    output logic       [ LANES-1:0]             out_lane_mask,
    output logic                                out_frame_start,
    output logic       [LANE_W-1:0]             out_start_lane,
    output logic                                out_damaged,
    output logic                                out_frame_pulse
);

  // Local sizes
  localparam int SPAN = 2 * LANES;
  localparam int LEVELS = LANE_W + 1;
  localparam int FIRST_LEVELS = (LEVELS + 1) / 2;
  localparam int COUNT_W = RANK_W;
  localparam int MOVE_W = LANE_W + 1;

  // Item type
  typedef struct packed {
    logic keep;
    logic [MOVE_W-1:0] move;
    payload_t payload;
  } item_t;

  // Block values that travel beside the network
  typedef struct packed {
    logic [LANE_W-1:0] offset;
    logic [COUNT_W-1:0] count;
    logic flush;
    logic drop;
    logic unlocked;
  } side_t;

  // Stage 1 offset and distances
  // Lane l starts at LANES + l and moves down by LANES - offset plus the
  // non-payload lanes before it.
  logic [2:0] valid_q;
  logic [LANE_W-1:0] offset_q;
  logic [MOVE_W-1:0] back_q;
  item_t [SPAN-1:0] items_d1;
  item_t [SPAN-1:0] items_q1;
  side_t [3:1] side_q;
  logic [LANE_W-1:0] offset_d;
  /* verilator lint_off UNUSEDSIGNAL */
  // Offset wraps modulo LANES
  logic [COUNT_W-1:0] filled;
  /* verilator lint_on UNUSEDSIGNAL */

  // Move distances
  always_comb begin
    for (int position = 0; position < LANES; position++) begin
      items_d1[position].keep = 1'b0;
      items_d1[position].move = '0;
      items_d1[position].payload = '0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      items_d1[LANES+lane].keep = in_keep[lane];
      items_d1[LANES+lane].move = back_q + MOVE_W'(in_skip[lane]);
      items_d1[LANES+lane].payload = in_payload[lane];
    end
  end

  // Packing offset
  assign filled   = COUNT_W'(offset_q) + in_count;
  assign offset_d = in_flush ? '0 : filled[LANE_W-1:0];

  // Stage valids and offset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      offset_q <= '0;
      back_q   <= MOVE_W'(LANES);
    end else begin
      valid_q <= {valid_q[1:0], in_valid};
      if (in_valid) begin
        offset_q <= offset_d;
        back_q   <= MOVE_W'(LANES) - MOVE_W'(offset_d);
      end
    end
  end

  // Stage 1 register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      items_q1 <= items_d1;
      side_q[1] <= '{
          offset: offset_q,
          count: in_count,
          flush: in_flush,
          drop: in_drop,
          unlocked: in_unlocked
      };
    end
  end

  // Side values, stages 2 and 3
  always_ff @(posedge clk) begin
    for (int stage = 2; stage <= 3; stage++) begin
      if (valid_q[stage-2]) begin
        side_q[stage] <= side_q[stage-1];
      end
    end
  end

  // Stages 2 and 3: network
  item_t [SPAN-1:0] items_d2;
  item_t [SPAN-1:0] items_q2;
  item_t [SPAN-1:0] items_d3;
  item_t [SPAN-1:0] items_q3;
  logic [LANE_W-1:0] offset_q3;
  logic [COUNT_W-1:0] count_q3;
  logic flush_q3;
  logic drop_q3;
  logic unlocked_q3;

  // Stage 3 side values
  assign offset_q3 = side_q[3].offset;
  assign count_q3 = side_q[3].count;
  assign flush_q3 = side_q[3].flush;
  assign drop_q3 = side_q[3].drop;
  assign unlocked_q3 = side_q[3].unlocked;

  // Network levels, first half
  fd_compact_levels #(
      .ITEMS      (SPAN),
      .MOVE_W     (MOVE_W),
      .WIDTH      ($bits(payload_t)),
      .FIRST_LEVEL(0),
      .LAST_LEVEL (FIRST_LEVELS)
  ) u_low_levels (
      .in_items (items_q1),
      .out_items(items_d2)
  );

  // Network levels, second half
  fd_compact_levels #(
      .ITEMS      (SPAN),
      .MOVE_W     (MOVE_W),
      .WIDTH      ($bits(payload_t)),
      .FIRST_LEVEL(FIRST_LEVELS),
      .LAST_LEVEL (LEVELS)
  ) u_high_levels (
      .in_items (items_q2),
      .out_items(items_d3)
  );

  // Network registers
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      items_q2 <= items_d2;
    end
    if (valid_q[1]) begin
      items_q3 <= items_d3;
    end
  end

  // Stage 4 buffer merge
  payload_t [LANES-1:0] buffer_q;
  payload_t [SPAN-1:0] merged;
  logic full;
  logic send;
  payload_t [LANES-1:0] word;
  logic [LANES-1:0] word_mask;
  logic word_start;
  logic [LANE_W-1:0] word_start_lane;
  logic word_damaged;

  // Merge with buffer
  always_comb begin
    for (int position = 0; position < SPAN; position++) begin
      merged[position] = items_q3[position].payload;
      if (position < LANES) begin
        if (LANE_W'(position) < offset_q3) begin
          merged[position] = buffer_q[position];
          merged[position].damaged = buffer_q[position].damaged || drop_q3;
        end
      end
    end

    full = (COUNT_W'(offset_q3) + count_q3) >= COUNT_W'(LANES);
    send = full || (flush_q3 && (offset_q3 != '0));
    word = merged[LANES-1:0];
    for (int lane = 0; lane < LANES; lane++) begin
      word_mask[lane] = full || (LANE_W'(lane) < offset_q3);
    end

    word_start = 1'b0;
    word_start_lane = '0;
    word_damaged = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (word_mask[lane]) begin
        word_start = word_start || word[lane].start;
        word_start_lane = word_start_lane | (word[lane].start ? LANE_W'(lane) : '0);
        word_damaged = word_damaged || word[lane].damaged;
      end
    end
  end

  // Buffer register
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      buffer_q <= full ? merged[SPAN-1:LANES] : merged[LANES-1:0];
    end
  end

  // Differential decoding. The first payload symbol of a frame, or after an
  // unlocked block or reset, is decoded against the fixed reference.
  localparam differential_t FIXED_REFERENCE = '{
      quadrant: 2'd0,
      magnitude: MAGNITUDE_W'(MAGNITUDE_MAX)
  };

  // Differential decoder
  function automatic llr_symbol_t decode(llr_symbol_t fields, logic [1:0] format,
                                         differential_t symbol, differential_t reference);
    logic [1:0] difference;
    logic [MAGNITUDE_W-1:0] magnitude;
    llr_t positive;
    difference = symbol.quadrant - reference.quadrant;
    magnitude = (symbol.magnitude < reference.magnitude) ? symbol.magnitude : reference.magnitude;
    positive = LLR_W'(magnitude);
    decode = fields;
    decode[0] = (difference[1] ^ difference[0]) ? -positive : positive;
    decode[sign_im_field(format)] = difference[1] ? -positive : positive;
  endfunction

  // Decoded symbols
  differential_t [1:0] last_q;
  llr_symbol_t [LANES-1:0] decoded_x;
  llr_symbol_t [LANES-1:0] decoded_y;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      differential_t reference_x;
      differential_t reference_y;
      if (word[lane].start) begin
        reference_x = FIXED_REFERENCE;
        reference_y = FIXED_REFERENCE;
      end else if (lane == 0) begin
        reference_x = last_q[0];
        reference_y = last_q[1];
      end else begin
        reference_x = word[(lane==0)?0 : lane-1].differential_x;
        reference_y = word[(lane==0)?0 : lane-1].differential_y;
      end
      decoded_x[lane] = word[lane].x;
      decoded_y[lane] = word[lane].y;
      if (word[lane].blind) begin
        decoded_x[lane] =
            decode(word[lane].x, word[lane].format, word[lane].differential_x, reference_x);
        decoded_y[lane] =
            decode(word[lane].y, word[lane].format, word[lane].differential_y, reference_y);
      end
    end
  end

  // Last reference register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= {FIXED_REFERENCE, FIXED_REFERENCE};
    end else if (valid_q[2]) begin
      if (unlocked_q3) begin
        last_q <= {FIXED_REFERENCE, FIXED_REFERENCE};
      end else if (full) begin
        last_q <= {word[LANES-1].differential_y, word[LANES-1].differential_x};
      end
    end
  end

  // Output valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_frame_pulse <= 1'b0;
    end else begin
      out_valid <= valid_q[2] && send;
      out_frame_pulse <= valid_q[2] && send && word_start;
    end
  end

  // Output word
  always_ff @(posedge clk) begin
    if (valid_q[2] && send) begin
      for (int lane = 0; lane < LANES; lane++) begin
        out_llr.x[lane] <= decoded_x[lane];
        out_llr.y[lane] <= decoded_y[lane];
      end
    end
  end

  // Output marks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_lane_mask <= '0;
      out_frame_start <= 1'b0;
      out_start_lane <= '0;
      out_damaged <= 1'b0;
    end else if (valid_q[2] && send) begin
      out_lane_mask <= word_mask;
      out_frame_start <= word_start;
      out_start_lane <= word_start_lane;
      out_damaged <= word_damaged;
    end
  end

endmodule
