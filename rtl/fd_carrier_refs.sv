// Reference path of carrier recovery. Known lanes give the symbol times the
// conjugate known sign pair, and a sliding window sums header groups of 16
// which are compacted to CPR_REFS_MAX slots per block. Each reference is
// averaged with up to two neighbours on either side, weighted by its own M,
// once the second reference after it has arrived or its lock interval has
// ended. A CORDIC per slot gives the phase, and the block's phases leave as one
// ordered push list.
module fd_carrier_refs
  import fd_pkg::*;
  import fd_carrier_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 in_valid,
    input  logic                                 in_lock,
    input  logic          [    INDEX_W-1:0]      in_index,
    input  symbol_block_t                        in_block,
    input  logic          [      LANES-1:0]      in_known,
    input  known_bits_t   [      LANES-1:0]      in_known_x,
    input  known_bits_t   [      LANES-1:0]      in_known_y,
    input  logic          [      LANES-1:0]      in_group_end,
    input  logic          [      LANES-1:0]      in_pilot,
    input  logic          [      LANES-1:0][1:0] in_avg_m,
    output logic                                 out_valid,
    output logic          [REF_COUNT_W-1:0]      out_count,
    output phase_entry_t  [         REFS:0]      out_entry
);

  // Local sizes
  localparam int EXT = HISTORY_LANES + LANES;
  localparam int SUM2_W = PRODUCT_W + 1;
  localparam int SUM4_W = PRODUCT_W + 2;
  localparam int SUM8_W = PRODUCT_W + 3;
  localparam int ENTRIES = REF_HISTORY + REFS;
  localparam int LANE_COUNT_W = $clog2(LANES + 1);
  localparam int SLOT_W = $bits(ref_slot_t);

  // Sum types
  typedef struct packed {
    logic signed [SUM4_W-1:0] re;
    logic signed [SUM4_W-1:0] im;
  } sum4_t;

  typedef struct packed {
    logic real_ref;
    ref_slot_t slot;
  } stream_entry_t;

  // Product with conjugate sign pair
  function automatic product_t known_product(cplx_t symbol, known_bits_t bits);
    logic signed [PRODUCT_W-1:0] re;
    logic signed [PRODUCT_W-1:0] im;
    re = PRODUCT_W'(symbol.re);
    im = PRODUCT_W'(symbol.im);
    known_product.re = (bits.re ? -re : re) + (bits.im ? -im : im);
    known_product.im = (bits.re ? -im : im) - (bits.im ? -re : re);
  endfunction

  // Reference widening
  function automatic ref_value_t widen_product(product_t value);
    widen_product.re = REF_W'(value.re);
    widen_product.im = REF_W'(value.im);
  endfunction

  // Stage 1 products and history
  logic [3:1] valid_q;
  logic lock_q[1:3];
  logic [INDEX_W-1:0] index_q1;
  product_t [LANES-1:0] product_x;
  product_t [LANES-1:0] product_y;
  product_t [LANES-1:0] product_x_q1;
  product_t [LANES-1:0] product_y_q1;
  product_t [HISTORY_LANES-1:0] history_x_q;
  product_t [HISTORY_LANES-1:0] history_y_q;
  product_t [HISTORY_LANES-1:0] history_x_q1;
  product_t [HISTORY_LANES-1:0] history_y_q1;
  /* verilator lint_off UNUSEDSIGNAL */
  // Newest lanes only
  product_t [EXT-1:0] stream_x;
  product_t [EXT-1:0] stream_y;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0] group_end_q1;
  logic [LANES-1:0] pilot_q1;
  logic [LANES-1:0][1:0] avg_m_q1;

  // Known products per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_product
    assign product_x[lane] = in_known[lane] ? known_product(
        in_block.x[lane], in_known_x[lane]
    ) : '0;
    assign product_y[lane] = in_known[lane] ? known_product(
        in_block.y[lane], in_known_y[lane]
    ) : '0;
  end

  // Index 0 is the oldest lane
  assign stream_x = {product_x, history_x_q};
  assign stream_y = {product_y, history_y_q};

  // Stage 1 to 3 valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      history_x_q <= '0;
      history_y_q <= '0;
    end else begin
      valid_q <= {valid_q[2:1], in_valid};
      if (in_valid) begin
        history_x_q <= stream_x[EXT-1-:HISTORY_LANES];
        history_y_q <= stream_y[EXT-1-:HISTORY_LANES];
      end
    end
  end

  // Stage 1 registers
  always_ff @(posedge clk) begin
    if (in_valid) begin
      lock_q[1] <= in_lock;
      index_q1 <= in_index;
      product_x_q1 <= product_x;
      product_y_q1 <= product_y;
      history_x_q1 <= history_x_q;
      history_y_q1 <= history_y_q;
      group_end_q1 <= in_group_end;
      pilot_q1 <= in_pilot;
      avg_m_q1 <= in_avg_m;
    end
  end

  // Stage 2 window sums
  logic [INDEX_W-1:0] index_q2;
  product_t [EXT-1:0] ext_x;
  product_t [EXT-1:0] ext_y;
  sum4_t [EXT-1:0] sum4_x;
  sum4_t [EXT-1:0] sum4_y;
  sum4_t [EXT-1:0] sum4_x_q2;
  sum4_t [EXT-1:0] sum4_y_q2;
  product_t [LANES-1:0] product_x_q2;
  product_t [LANES-1:0] product_y_q2;
  logic [LANES-1:0] group_end_q2;
  logic [LANES-1:0] pilot_q2;
  logic [LANES-1:0][1:0] avg_m_q2;

  // Extended streams
  assign ext_x = {product_x_q1, history_x_q1};
  assign ext_y = {product_y_q1, history_y_q1};

  // Four-lane window
  function automatic sum4_t window4(product_t [EXT-1:0] ext, int position);
    logic signed [SUM2_W-1:0] pair_re[2];
    logic signed [SUM2_W-1:0] pair_im[2];
    for (int half = 0; half < 2; half++) begin
      pair_re[half] = '0;
      pair_im[half] = '0;
      for (int offset = 0; offset < 2; offset++) begin
        if (position - 2 * half - offset >= 0) begin
          pair_re[half] = pair_re[half] + SUM2_W'(ext[position-2*half-offset].re);
          pair_im[half] = pair_im[half] + SUM2_W'(ext[position-2*half-offset].im);
        end
      end
    end
    window4.re = SUM4_W'(pair_re[0]) + SUM4_W'(pair_re[1]);
    window4.im = SUM4_W'(pair_im[0]) + SUM4_W'(pair_im[1]);
  endfunction

  for (genvar position = 0; position < EXT; position++) begin : g_window4
    assign sum4_x[position] = window4(ext_x, position);
    assign sum4_y[position] = window4(ext_y, position);
  end

  // Stage 2 registers
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      index_q2 <= index_q1;
      sum4_x_q2 <= sum4_x;
      sum4_y_q2 <= sum4_y;
      product_x_q2 <= product_x_q1;
      product_y_q2 <= product_y_q1;
      group_end_q2 <= group_end_q1;
      pilot_q2 <= pilot_q1;
      avg_m_q2 <= avg_m_q1;
    end
  end

  // Stage 3 group sums
  logic [LANES-1:0] ref_q3;
  ref_slot_t [LANES-1:0] slot_d3;
  ref_slot_t [LANES-1:0] slot_q3;

  // Sixteen-lane window
  function automatic ref_value_t window16(sum4_t [EXT-1:0] sum4, int position);
    logic signed [SUM8_W-1:0] high_re;
    logic signed [SUM8_W-1:0] high_im;
    logic signed [SUM8_W-1:0] low_re;
    logic signed [SUM8_W-1:0] low_im;
    high_re = SUM8_W'(sum4[position].re) + SUM8_W'(sum4[position-4].re);
    high_im = SUM8_W'(sum4[position].im) + SUM8_W'(sum4[position-4].im);
    low_re = SUM8_W'(sum4[position-8].re) + SUM8_W'(sum4[position-12].re);
    low_im = SUM8_W'(sum4[position-8].im) + SUM8_W'(sum4[position-12].im);
    window16.re = REF_W'(high_re) + REF_W'(low_re);
    window16.im = REF_W'(high_im) + REF_W'(low_im);
  endfunction

  // Reference values per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_reference
    always_comb begin
      if (group_end_q2[lane]) begin
        slot_d3[lane].x = window16(sum4_x_q2, HISTORY_LANES + lane);
        slot_d3[lane].y = window16(sum4_y_q2, HISTORY_LANES + lane);
      end else begin
        slot_d3[lane].x = widen_product(product_x_q2[lane]);
        slot_d3[lane].y = widen_product(product_y_q2[lane]);
      end
      slot_d3[lane].position = index_q2 + INDEX_W'(lane);
      slot_d3[lane].avg_m = (avg_m_q2[lane] > 2'(AVG_M_MAX)) ? 2'(AVG_M_MAX) : avg_m_q2[lane];
    end
  end

  // Lock delay
  always_ff @(posedge clk) begin
    for (int stage = 2; stage <= 3; stage++) begin
      if (valid_q[stage-1]) begin
        lock_q[stage] <= lock_q[stage-1];
      end
    end
  end

  // Stage 3 registers
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      ref_q3  <= group_end_q2 | pilot_q2;
      slot_q3 <= slot_d3;
    end
  end

  // Stages 4 to 6 compaction
  logic compact_valid;
  logic [LANE_COUNT_W-1:0] compact_count;
  logic [REFS-1:0] compact_keep;
  logic [REFS-1:0][SLOT_W-1:0] compact_data;
  logic [COMPACT_LAT-1:0] lock_compact_q;

  // Reference compaction
  fd_compact #(
      .ITEMS    (LANES),
      .OUT_ITEMS(REFS),
      .WIDTH    (SLOT_W)
  ) u_compact (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[3]),
      .in_keep  (ref_q3),
      .in_data  (slot_q3),
      .out_valid(compact_valid),
      .out_count(compact_count),
      .out_keep (compact_keep),
      .out_data (compact_data)
  );

  // The lock moves with the compaction, which advances every cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_compact_q <= '0;
    end else begin
      lock_compact_q <= {lock_compact_q[COMPACT_LAT-2:0], valid_q[3] && lock_q[3]};
    end
  end

  // Stage 7 reference stream
  logic [9:7] entry_valid_q;
  logic last_q7;
  logic [REF_COUNT_W-1:0] complete_q7;
  stream_entry_t [ENTRIES-1:0] entry_q7;
  stream_entry_t [REF_HISTORY-1:0] history_q;
  logic lock_previous_q;
  logic block_lock;
  logic block_last;
  logic [REF_COUNT_W-1:0] complete;
  stream_entry_t [ENTRIES-1:0] entry;
  stream_entry_t [REF_HISTORY-1:0] history_d;

  // Block lock and interval end
  assign block_lock = lock_compact_q[COMPACT_LAT-1];
  assign block_last = !block_lock && lock_previous_q;

  // Reference stream entries
  always_comb begin
    entry[REF_HISTORY-1:0] = history_q;
    for (int slot = 0; slot < REFS; slot++) begin
      entry[REF_HISTORY+slot].real_ref = block_lock && compact_keep[slot];
      entry[REF_HISTORY+slot].slot = '0;
      if (entry[REF_HISTORY+slot].real_ref) begin
        entry[REF_HISTORY+slot].slot = ref_slot_t'(compact_data[slot]);
      end
    end

    // An interval end completes the last two references against zeros.
    if (block_lock) begin
      complete = REF_COUNT_W'(compact_count);
    end else if (block_last) begin
      complete = REF_COUNT_W'(REF_HISTORY / 2);
    end else begin
      complete = '0;
    end

    history_d = '0;
    if (block_lock) begin
      for (int count = 0; count <= REFS; count++) begin
        if (compact_count == LANE_COUNT_W'(count)) begin
          history_d = entry[count+:REF_HISTORY];
        end
      end
    end
  end

  // Stage 7 to 9 valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      history_q <= '0;
      lock_previous_q <= 1'b0;
    end else begin
      entry_valid_q <= {entry_valid_q[8:7], compact_valid};
      if (compact_valid) begin
        history_q <= history_d;
        lock_previous_q <= block_lock;
      end
    end
  end

  // Stage 7 registers
  always_ff @(posedge clk) begin
    if (compact_valid) begin
      last_q7 <= block_last;
      complete_q7 <= complete;
      entry_q7 <= entry;
    end
  end

  // Stage 8 neighbour pairs
  logic last_q8;
  logic [REF_COUNT_W-1:0] complete_q8;
  logic [REFS-1:0] slot_valid_q8;
  logic [REFS-1:0][INDEX_W-1:0] position_q8;
  logic [REFS-1:0][1:0] avg_m_q8;
  average_t [REFS-1:0] center_x_q8;
  average_t [REFS-1:0] center_y_q8;
  average_t [REFS-1:0] near_x_q8;
  average_t [REFS-1:0] near_y_q8;
  average_t [REFS-1:0] far_x_q8;
  average_t [REFS-1:0] far_y_q8;

  // Neighbour sums
  function automatic average_t widen_ref(ref_value_t value);
    widen_ref.re = AVG_W'(value.re);
    widen_ref.im = AVG_W'(value.im);
  endfunction

  function automatic average_t add_refs(ref_value_t left, ref_value_t right, logic enable);
    add_refs.re = enable ? AVG_W'(left.re) + AVG_W'(right.re) : '0;
    add_refs.im = enable ? AVG_W'(left.im) + AVG_W'(right.im) : '0;
  endfunction

  // Stage 8 registers
  always_ff @(posedge clk) begin
    if (entry_valid_q[7]) begin
      last_q8 <= last_q7;
      complete_q8 <= complete_q7;
      for (int slot = 0; slot < REFS; slot++) begin
        slot_valid_q8[slot] <= (REF_COUNT_W'(slot) < complete_q7) && entry_q7[slot+2].real_ref;
        position_q8[slot] <= entry_q7[slot+2].slot.position;
        avg_m_q8[slot] <= entry_q7[slot+2].slot.avg_m;
        center_x_q8[slot] <= widen_ref(entry_q7[slot+2].slot.x);
        center_y_q8[slot] <= widen_ref(entry_q7[slot+2].slot.y);
        near_x_q8[slot] <= add_refs(
            entry_q7[slot+1].slot.x, entry_q7[slot+3].slot.x, entry_q7[slot+2].slot.avg_m != 2'd0
        );
        near_y_q8[slot] <= add_refs(
            entry_q7[slot+1].slot.y, entry_q7[slot+3].slot.y, entry_q7[slot+2].slot.avg_m != 2'd0
        );
        far_x_q8[slot] <= add_refs(
            entry_q7[slot].slot.x, entry_q7[slot+4].slot.x, entry_q7[slot+2].slot.avg_m == 2'd2
        );
        far_y_q8[slot] <= add_refs(
            entry_q7[slot].slot.y, entry_q7[slot+4].slot.y, entry_q7[slot+2].slot.avg_m == 2'd2
        );
      end
    end
  end

  // Stage 9: averages
  average_t [REFS-1:0] average_x_q9;
  average_t [REFS-1:0] average_y_q9;

  // Stage 9 averages
  always_ff @(posedge clk) begin
    if (entry_valid_q[8]) begin
      for (int slot = 0; slot < REFS; slot++) begin
        average_x_q9[slot].re <= center_x_q8[slot].re + near_x_q8[slot].re + far_x_q8[slot].re;
        average_x_q9[slot].im <= center_x_q8[slot].im + near_x_q8[slot].im + far_x_q8[slot].im;
        average_y_q9[slot].re <= center_y_q8[slot].re + near_y_q8[slot].re + far_y_q8[slot].re;
        average_y_q9[slot].im <= center_y_q8[slot].im + near_y_q8[slot].im + far_y_q8[slot].im;
      end
    end
  end

  // Slot sideband alongside the CORDIC
  typedef struct packed {
    logic last;
    logic [REF_COUNT_W-1:0] complete;
    logic [REFS-1:0] slot_valid;
    logic [REFS-1:0][INDEX_W-1:0] position;
    logic [REFS-1:0][1:0] avg_m;
  } slot_side_t;

  // Side line addressing
  typedef logic [SIDE_ADDR_W-1:0] side_addr_t;

  function automatic side_addr_t next_side(side_addr_t address);
    return (address == side_addr_t'(SIDE_DEPTH - 1)) ? '0 : address + side_addr_t'(1);
  endfunction

  // The sideband waits out the CORDIC in a RAM delay line. It is read one cycle
  // ahead, so the word is ready in the same cycle as the phases.
  logic [CORDIC_LAT-1:0] side_pending_q;
  side_addr_t side_write_addr_q;
  side_addr_t side_read_addr_q;
  logic side_read;
  slot_side_t side_write;
  slot_side_t side_read_data;

  assign side_read  = side_pending_q[CORDIC_LAT-1];
  assign side_write = '{
          last: last_q8,
          complete: complete_q8,
          slot_valid: slot_valid_q8,
          position: position_q8,
          avg_m: avg_m_q8
      };

  // Side line pending and addresses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_pending_q <= '0;
      side_write_addr_q <= '0;
      side_read_addr_q <= '0;
    end else begin
      side_pending_q <= {side_pending_q[CORDIC_LAT-2:0], entry_valid_q[8]};
      if (entry_valid_q[8]) begin
        side_write_addr_q <= next_side(side_write_addr_q);
      end
      if (side_read) begin
        side_read_addr_q <= next_side(side_read_addr_q);
      end
    end
  end

  // Side line RAM
  fd_ram_1r1w #(
      .WIDTH($bits(slot_side_t)),
      .DEPTH(SIDE_DEPTH)
  ) u_side_line (
      .clk         (clk),
      .write_enable(entry_valid_q[8]),
      .write_addr  (side_write_addr_q),
      .write_data  (side_write),
      .read_enable (side_read),
      .read_addr   (side_read_addr_q),
      .read_data   (side_read_data)
  );

  // Stages 10 to 17: phases
  /* verilator lint_off UNUSEDSIGNAL */
  // One CORDIC valid for all
  logic [REFS-1:0] cordic_valid_x;
  logic [REFS-1:0] cordic_valid_y;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [REFS-1:0][PHASE_W-1:0] phase_x;
  logic [REFS-1:0][PHASE_W-1:0] phase_y;

  // Phase CORDICs
  for (genvar slot = 0; slot < REFS; slot++) begin : g_cordic
    /* verilator lint_off UNUSEDSIGNAL */
    // Magnitude unused
    logic [AVG_W+1:0] magnitude_x;
    logic [AVG_W+1:0] magnitude_y;
    /* verilator lint_on UNUSEDSIGNAL */

    fd_cordic #(
        .IN_W(AVG_W)
    ) u_cordic_x (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid     (entry_valid_q[9]),
        .in_x         (average_x_q9[slot].re),
        .in_y         (average_x_q9[slot].im),
        .out_valid    (cordic_valid_x[slot]),
        .out_phase    (phase_x[slot]),
        .out_magnitude(magnitude_x)
    );

    fd_cordic #(
        .IN_W(AVG_W)
    ) u_cordic_y (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid     (entry_valid_q[9]),
        .in_x         (average_y_q9[slot].re),
        .in_y         (average_y_q9[slot].im),
        .out_valid    (cordic_valid_y[slot]),
        .out_phase    (phase_y[slot]),
        .out_magnitude(magnitude_y)
    );
  end

  // Stage 18 push list
  logic cordic_valid;
  slot_side_t side;
  logic [REF_COUNT_W-1:0] finished;
  logic [REF_COUNT_W-1:0] skipped;
  phase_entry_t [REFS:0] push_entry;

  // CORDIC outputs
  assign cordic_valid = cordic_valid_x[0];
  assign side = side_read_data;

  // The finished slots are a contiguous run that ends at the complete count.
  always_comb begin
    finished = '0;
    for (int slot = 0; slot < REFS; slot++) begin
      finished = finished + REF_COUNT_W'(side.slot_valid[slot]);
    end
    skipped = side.complete - finished;

    push_entry = '0;
    for (int slot = 0; slot < REFS; slot++) begin
      for (int shift = 0; shift <= REF_HISTORY / 2; shift++) begin
        if ((skipped == REF_COUNT_W'(shift)) && (slot + shift < REFS)) begin
          push_entry[slot].phase_x  = phase_x[slot+shift];
          push_entry[slot].phase_y  = phase_y[slot+shift];
          push_entry[slot].position = side.position[slot+shift];
          push_entry[slot].avg_m = side.avg_m[slot+shift];
        end
      end
    end
    for (int slot = 0; slot <= REFS; slot++) begin
      if (REF_COUNT_W'(slot) == finished) begin
        push_entry[slot].last = side.last;
      end
    end
  end

  // Output valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= cordic_valid;
    end
  end

  // Push list register
  always_ff @(posedge clk) begin
    if (cordic_valid) begin
      out_count <= finished + REF_COUNT_W'(side.last);
      out_entry <= push_entry;
    end
  end

endmodule
