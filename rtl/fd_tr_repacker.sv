// Repacker between the interpolator and the equalizer. Each block adds
// SPB - 2, SPB or SPB + 2 samples to a buffer of up to three blocks, and
// exactly SPB samples leave on every cycle that holds them. The occupancy
// is decided in the first cycle and the samples follow three cycles later
// through a two-step barrel shifter, so the buffer sees the same sequence
// of appends, emits and drops. A tap centering step removes or repeats one
// symbol right after an emitted block, and the next block announces it.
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
    input  logic signed   [            1:0] in_centre_step,
    input  logic                            in_commit,
    input  logic          [     SLOT_W-1:0] in_index,
    output logic                            out_valid,
    output sample_block_t                   out_block,
    output block_tag_t                      out_tag,
    output centre_shift_t                   out_centre,
    output logic                            overflow,
    // Drop outcome per block
    output logic                            drop_valid,
    output logic          [     SLOT_W-1:0] drop_index,
    output logic                            drop_flag,
    // Control state, for the checker
    output logic          [OCCUPANCY_W-1:0] occupancy,
    output logic                            marker_pending,
    output logic                            centre_pending
);

  // Local sizes
  localparam int HELD = 2 * SPB;
  localparam int LOW_W = 4;
  localparam int PAIR_W = $clog2(SPB);

  // Occupancy and operation types
  typedef logic [OCCUPANCY_W-1:0] occupancy_t;
  typedef logic signed [1:0] centre_step_t;

  typedef struct packed {
    logic append;
    logic emit;
    logic drop;
    logic remove;
    logic repeat_pair;
    occupancy_t offset;
    logic [SEQ_W-1:0] seq;
    logic commit;
    logic dropped_before;
    centre_step_t announced;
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
  logic marker_d;
  occupancy_t marker_position_d;
  centre_step_t centre_pending_q;
  centre_step_t announce_q;
  centre_step_t pending;
  logic hold;
  logic remove;
  logic repeat_pair;
  occupancy_t release_count;

  // Occupancy next state
  always_comb begin
    fill = occupancy_q;
    if (in_valid) begin
      fill = occupancy_q + occupancy_t'(SPB) + occupancy_t'(2 * in_step);
    end

    // Centering steps are taken only on cycles with an input block, so one
    // idle cycle still clears any surplus and the model needs one idle bit
    pending = (in_valid && in_centre_step != '0) ? in_centre_step : centre_pending_q;
    hold = in_valid && pending == -2'sd1 && fill == occupancy_t'(SPB);
    remove = in_valid && pending == -2'sd1 && fill >= occupancy_t'(SPB + 2);
    repeat_pair = in_valid && pending == 2'sd1 && fill >= occupancy_t'(SPB)
        && fill <= occupancy_t'(3 * SPB - 4);
    release_count = remove ? occupancy_t'(SPB + 2) : repeat_pair ? occupancy_t'(SPB - 2)
        : occupancy_t'(SPB);

    emit = fill >= occupancy_t'(SPB) && !hold;
    after_emit = emit ? fill - release_count : fill;
    drop = after_emit >= occupancy_t'(HELD);

    marker = marker_q;
    marker_position = marker_position_q;
    if (in_valid && in_commit) begin
      marker = 1'b1;
      marker_position = occupancy_q;
    end
    commit_out = 1'b0;
    marker_d = marker;
    marker_position_d = marker_position;
    if (emit && marker) begin
      if (marker_position < occupancy_t'(SPB)) begin
        commit_out  = 1'b1;
        marker_d = 1'b0;
      end else if (remove && marker_position < occupancy_t'(SPB + 2)) begin
        marker_position_d = '0;
      end else begin
        marker_position_d = marker_position - release_count;
      end
    end
    if (drop && marker_d) begin
      if (marker_position_d < occupancy_t'(SPB)) begin
        marker_position_d = '0;
      end else begin
        marker_position_d = marker_position_d - occupancy_t'(SPB);
      end
    end
  end

  // Occupancy registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q       <= '0;
      seq_q             <= '0;
      marker_q          <= 1'b0;
      marker_position_q <= '0;
      drop_pending_q    <= 1'b0;
      centre_pending_q  <= '0;
      announce_q        <= '0;
    end else begin
      occupancy_q       <= drop ? after_emit - occupancy_t'(SPB) : after_emit;
      marker_q          <= marker_d;
      marker_position_q <= marker_position_d;
      centre_pending_q  <= (remove || repeat_pair) ? '0 : pending;
      if (emit) begin
        announce_q <= remove ? -2'sd1 : repeat_pair ? 2'sd1 : 2'sd0;
      end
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
  assign centre_pending = centre_pending_q != '0;

  // Operation pipeline
  op_t [2:0] op_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q <= '0;
    end else begin
      op_q[0].append         <= in_valid;
      op_q[0].emit           <= emit;
      op_q[0].drop           <= drop;
      op_q[0].remove         <= remove;
      op_q[0].repeat_pair    <= repeat_pair;
      op_q[0].announced      <= announce_q;
      op_q[0].offset         <= occupancy_q;
      op_q[0].seq            <= seq_q;
      op_q[0].commit         <= commit_out;
      op_q[0].dropped_before <= drop_pending_q;
      op_q[2:1]              <= op_q[1:0];
    end
  end

  // Data path planes
  localparam int COMPONENTS = 4;

  // Shift amounts
  logic [LOW_W-1:0] low_shift;
  logic [PAIR_W-LOW_W:0] high_shift;
  logic [HELD-1:0] take_placed;
  comp_t [COMPONENTS-1:0][INPUTS-1:0] in_planes;
  comp_t [COMPONENTS-1:0][SPB-1:0] out_planes;
  comp_t [COMPONENTS-1:0][1:0] pair_planes;

  assign low_shift  = op_q[0].offset[LOW_W:1];
  assign high_shift = (PAIR_W - LOW_W + 1)'(op_q[1].offset >> (LOW_W + 1));

  // Placed sample mask
  always_comb begin
    for (int p = 0; p < HELD; p++) begin
      take_placed[p] = op_q[2].append && occupancy_t'(p) >= op_q[2].offset;
    end
  end

  // Input planes
  for (genvar i = 0; i < INPUTS; i++) begin : g_in
    assign in_planes[0][i] = in_x[i].re;
    assign in_planes[1][i] = in_x[i].im;
    assign in_planes[2][i] = in_y[i].re;
    assign in_planes[3][i] = in_y[i].im;
  end

  // Plane data paths
  for (genvar c = 0; c < COMPONENTS; c++) begin : g_plane
    fd_tr_repacker_plane u_plane (
        .clk          (clk),
        .in_valid     (in_valid),
        .in_step      (in_step),
        .in_data      (in_planes[c]),
        .low_enable   (op_q[0].append),
        .low_shift    (low_shift),
        .high_enable  (op_q[1].append),
        .high_shift   (high_shift),
        .take_placed  (take_placed),
        .held_enable  (op_q[2].append || op_q[2].emit),
        .held_by_held (op_q[2].emit && op_q[2].drop),
        .held_by_block(op_q[2].emit || op_q[2].drop),
        .held_by_remove(op_q[2].remove),
        .held_by_repeat(op_q[2].repeat_pair),
        .out_enable   (op_q[2].emit),
        .out_data     (out_planes[c]),
        .pair_data    (pair_planes[c])
    );
  end

  // Output planes
  for (genvar i = 0; i < SPB; i++) begin : g_out
    assign out_block.x[i].re = out_planes[0][i];
    assign out_block.x[i].im = out_planes[1][i];
    assign out_block.y[i].re = out_planes[2][i];
    assign out_block.y[i].im = out_planes[3][i];
  end

  // Output valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      overflow  <= 1'b0;
    end else begin
      out_valid <= op_q[2].emit;
      overflow  <= op_q[2].drop;
    end
  end

  // Output tag
  always_ff @(posedge clk) begin
    if (op_q[2].emit) begin
      out_tag.seq     <= op_q[2].seq;
      out_tag.commit  <= op_q[2].commit;
      out_tag.drop    <= op_q[2].dropped_before;
      out_centre.step <= op_q[2].announced;
      for (int i = 0; i < 2; i++) begin
        if (op_q[2].announced == -2'sd1) begin
          out_centre.x[i] <= '{re: pair_planes[0][i], im: pair_planes[1][i]};
          out_centre.y[i] <= '{re: pair_planes[2][i], im: pair_planes[3][i]};
        end else begin
          out_centre.x[i] <= '0;
          out_centre.y[i] <= '0;
        end
      end
    end
  end

endmodule
