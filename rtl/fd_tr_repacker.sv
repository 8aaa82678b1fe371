// Repacker between the interpolator and the equalizer. Each block adds
// SPB - 2, SPB or SPB + 2 samples to a buffer of up to three blocks, and
// exactly SPB samples leave on every cycle that holds them. The occupancy
// is decided in the first cycle and the samples follow three cycles later
// through a two-step barrel shifter, so the buffer sees the same sequence
// of appends, emits and drops.
module fd_tr_repacker
  import fd_pkg::*;
#(
    localparam int INPUTS = SPB + 2,
    localparam int SLOT_W = 5,
    localparam int OCCUPANCY_W = $clog2(3 * SPB + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  cplx_t         [     INPUTS-1:0] in_x,
    input  cplx_t         [     INPUTS-1:0] in_y,
    input  logic signed   [            1:0] in_step,
    input  logic                            in_commit,
    input  logic          [     SLOT_W-1:0] in_index,
    output logic                            out_valid,
    output sample_block_t                   out_block,
    output block_tag_t                      out_tag,
    output logic                            overflow,
    // Drop outcome of every appended block, for the loop
    output logic                            drop_valid,
    output logic          [     SLOT_W-1:0] drop_index,
    output logic                            drop_flag,
    // Control state, for the checker
    output logic          [OCCUPANCY_W-1:0] occupancy,
    output logic                            marker_pending
);

  localparam int CAPACITY = 3 * SPB;
  localparam int HELD = 2 * SPB;
  localparam int LOW_W = 4;
  localparam int LOW_SPAN = 2 * ((1 << LOW_W) - 1);
  localparam int SHIFTED = INPUTS + LOW_SPAN;
  localparam int HIGH_STEP = 2 << LOW_W;
  localparam int HIGH_COUNT = ((SPB >> LOW_W) > 0) ? (SPB >> LOW_W) : 1;
  localparam int PAIR_W = $clog2(SPB);

  typedef logic [OCCUPANCY_W-1:0] occupancy_t;

  typedef struct packed {
    cplx_t x;
    cplx_t y;
  } pair_t;

  typedef struct packed {
    logic append;
    logic emit;
    logic drop;
    occupancy_t offset;
    logic [SEQ_W-1:0] seq;
    logic commit;
    logic dropped_before;
  } op_t;

  // Control, one decision per cycle
  occupancy_t occupancy_q;
  occupancy_t fill;
  occupancy_t after_emit;
  logic emit;
  logic drop;
  logic [SEQ_W-1:0] seq_q;
  logic marker_q;
  occupancy_t marker_position_q;
  logic drop_pending_q;
  logic marker;
  occupancy_t marker_position;
  logic commit_out;
  logic marker_next;
  occupancy_t marker_position_next;

  always_comb begin
    fill = occupancy_q;
    if (in_valid) begin
      fill = occupancy_q + occupancy_t'(SPB) + occupancy_t'(2 * in_step);
    end
    emit = fill >= occupancy_t'(SPB);
    after_emit = emit ? fill - occupancy_t'(SPB) : fill;
    drop = after_emit >= occupancy_t'(HELD);

    marker = marker_q;
    marker_position = marker_position_q;
    if (in_valid && in_commit) begin
      marker = 1'b1;
      marker_position = occupancy_q;
    end
    commit_out = 1'b0;
    marker_next = marker;
    marker_position_next = marker_position;
    if (emit && marker) begin
      if (marker_position < occupancy_t'(SPB)) begin
        commit_out  = 1'b1;
        marker_next = 1'b0;
      end else begin
        marker_position_next = marker_position - occupancy_t'(SPB);
      end
    end
    if (drop && marker_next) begin
      if (marker_position_next < occupancy_t'(SPB)) begin
        marker_position_next = '0;
      end else begin
        marker_position_next = marker_position_next - occupancy_t'(SPB);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q       <= '0;
      seq_q             <= '0;
      marker_q          <= 1'b0;
      marker_position_q <= '0;
      drop_pending_q    <= 1'b0;
    end else begin
      occupancy_q       <= drop ? after_emit - occupancy_t'(SPB) : after_emit;
      marker_q          <= marker_next;
      marker_position_q <= marker_position_next;
      if (emit) begin
        seq_q <= seq_q + 1'b1;
      end
      if (drop) begin
        drop_pending_q <= 1'b1;
      end else if (emit) begin
        drop_pending_q <= 1'b0;
      end
    end
  end

  assign drop_valid     = in_valid;
  assign drop_index     = in_index;
  assign drop_flag      = drop;
  assign occupancy      = occupancy_q;
  assign marker_pending = marker_q;

  // Operation pipeline
  op_t [2:0] op_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q <= '0;
    end else begin
      op_q[0].append         <= in_valid;
      op_q[0].emit           <= emit;
      op_q[0].drop           <= drop;
      op_q[0].offset         <= occupancy_q;
      op_q[0].seq            <= seq_q;
      op_q[0].commit         <= commit_out;
      op_q[0].dropped_before <= drop_pending_q;
      op_q[2:1]              <= op_q[1:0];
    end
  end

  // Trim to the block's contribution
  pair_t [INPUTS-1:0] trimmed_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int i = 0; i < INPUTS; i++) begin
        if (in_step == 2'sd1) begin
          trimmed_q[i] <= {in_x[i], in_y[i]};
        end else if (in_step == 2'sd0) begin
          trimmed_q[i] <= (i + 2 < INPUTS) ? {in_x[i+2], in_y[i+2]} : '0;
        end else begin
          trimmed_q[i] <= (i + 4 < INPUTS) ? {in_x[i+4], in_y[i+4]} : '0;
        end
      end
    end
  end

  // Barrel shift to the offset, low pair bits then high pair bits
  pair_t [SHIFTED-1:0] low_q;
  pair_t [CAPACITY-1:0] placed_q;
  logic [LOW_W-1:0] low_shift;
  logic [PAIR_W-LOW_W:0] high_shift;

  assign low_shift  = op_q[0].offset[LOW_W:1];
  assign high_shift = (PAIR_W - LOW_W + 1)'(op_q[1].offset >> (LOW_W + 1));

  for (genvar p = 0; p < SHIFTED; p++) begin : g_low
    pair_t [(1<<LOW_W)-1:0] candidate;

    for (genvar s = 0; s < (1 << LOW_W); s++) begin : g_candidate
      if (p - 2 * s >= 0 && p - 2 * s < INPUTS) begin : g_in
        assign candidate[s] = trimmed_q[p-2*s];
      end else begin : g_out
        assign candidate[s] = '0;
      end
    end

    always_ff @(posedge clk) begin
      if (op_q[0].append) begin
        low_q[p] <= candidate[low_shift];
      end
    end
  end

  for (genvar p = 0; p < CAPACITY; p++) begin : g_high
    pair_t [HIGH_COUNT-1:0] candidate;

    for (genvar s = 0; s < HIGH_COUNT; s++) begin : g_candidate
      if (p - HIGH_STEP * s >= 0 && p - HIGH_STEP * s < SHIFTED) begin : g_in
        assign candidate[s] = low_q[p-HIGH_STEP*s];
      end else begin : g_out
        assign candidate[s] = '0;
      end
    end

    always_ff @(posedge clk) begin
      if (op_q[1].append) begin
        placed_q[p] <= (int'(high_shift) < HIGH_COUNT) ? candidate[high_shift] : '0;
      end
    end
  end

  // Merge, emit and shift down
  pair_t [HELD-1:0] held_q;
  pair_t [CAPACITY-1:0] merged;

  always_comb begin
    for (int p = 0; p < CAPACITY; p++) begin
      if (op_q[2].append && occupancy_t'(p) >= op_q[2].offset) begin
        merged[p] = placed_q[p];
      end else if (p < HELD) begin
        merged[p] = held_q[p];
      end else begin
        merged[p] = placed_q[p];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_q[2].append || op_q[2].emit) begin
      for (int p = 0; p < HELD; p++) begin
        if (op_q[2].emit && op_q[2].drop) begin
          held_q[p] <= (p + HELD < CAPACITY) ? merged[p+HELD] : '0;
        end else if (op_q[2].emit || op_q[2].drop) begin
          held_q[p] <= merged[p+SPB];
        end else begin
          held_q[p] <= merged[p];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      overflow  <= 1'b0;
    end else begin
      out_valid <= op_q[2].emit;
      overflow  <= op_q[2].drop;
    end
  end

  always_ff @(posedge clk) begin
    if (op_q[2].emit) begin
      for (int i = 0; i < SPB; i++) begin
        out_block.x[i] <= merged[i].x;
        out_block.y[i] <= merged[i].y;
      end
      out_tag.seq    <= op_q[2].seq;
      out_tag.commit <= op_q[2].commit;
      out_tag.drop   <= op_q[2].dropped_before;
    end
  end

endmodule
