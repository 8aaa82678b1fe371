// One sample component (x or y, real or imaginary) of every pair through the
// repacker's data path: trim, the two-step barrel shift, merge, shift down
// and output. Every component takes the same moves, so the parent runs four
// planes and decides the moves once. The shifters are procedural loops
// rather than generate blocks, which keeps the elaboration of the parents
// small at 128 lanes.
module fd_tr_repacker_plane
  import fd_pkg::*;
#(
    localparam int INPUTS = SPB + 2,
    localparam int LOW_W  = 4,
    localparam int PAIR_W = $clog2(SPB)
) (
    input  logic                         clk,
    input  logic                         in_valid,
    input  logic signed [           1:0] in_step,
    input  comp_t       [    INPUTS-1:0] in_data,
    input  logic                         low_enable,
    input  logic        [     LOW_W-1:0] low_shift,
    input  logic                         high_enable,
    input  logic        [PAIR_W-LOW_W:0] high_shift,
    input  logic        [     2*SPB-1:0] take_placed,
    input  logic                         held_enable,
    input  logic                         held_by_held,
    input  logic                         held_by_block,
    input  logic                         held_by_remove,
    input  logic                         held_by_repeat,
    input  logic                         out_enable,
    output comp_t       [       SPB-1:0] out_data,
    output comp_t       [           1:0] pair_data
);

  // Local sizes
  localparam int CAPACITY = 3 * SPB;
  localparam int HELD = 2 * SPB;
  localparam int LOW_COUNT = 1 << LOW_W;
  localparam int LOW_SPAN = 2 * (LOW_COUNT - 1);
  localparam int SHIFTED = INPUTS + LOW_SPAN;
  localparam int HIGH_STEP = 2 << LOW_W;
  localparam int HIGH_COUNT = ((SPB >> LOW_W) > 0) ? (SPB >> LOW_W) : 1;

  // Trim to the block's contribution
  comp_t [INPUTS-1:0] trimmed_q;

  // Trim register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int i = 0; i < INPUTS; i++) begin
        if (in_step == 2'sd1) begin
          trimmed_q[i] <= in_data[i];
        end else if (in_step == 2'sd0) begin
          trimmed_q[i] <= (i + 2 < INPUTS) ? in_data[i+2] : '0;
        end else begin
          trimmed_q[i] <= (i + 4 < INPUTS) ? in_data[i+4] : '0;
        end
      end
    end
  end

  // Two-step barrel shift
  comp_t [ SHIFTED-1:0] low_q;
  comp_t [CAPACITY-1:0] placed_q;
  comp_t [ SHIFTED-1:0] low_d;
  comp_t [CAPACITY-1:0] placed_d;

  // Low shift
  always_comb begin
    for (int p = 0; p < SHIFTED; p++) begin
      comp_t [LOW_COUNT-1:0] candidate;
      for (int s = 0; s < LOW_COUNT; s++) begin
        candidate[s] = (p - 2 * s >= 0 && p - 2 * s < INPUTS) ? trimmed_q[p-2*s] : '0;
      end
      low_d[p] = candidate[low_shift];
    end
  end

  // High shift and merge
  always_comb begin
    for (int p = 0; p < CAPACITY; p++) begin
      comp_t [HIGH_COUNT-1:0] candidate;
      for (int s = 0; s < HIGH_COUNT; s++) begin
        candidate[s] = (p - HIGH_STEP * s >= 0 && p - HIGH_STEP * s < SHIFTED) ?
            low_q[p-HIGH_STEP*s] : '0;
      end
      placed_d[p] = (int'(high_shift) < HIGH_COUNT) ? candidate[high_shift] : '0;
    end
  end

  // Shift register
  always_ff @(posedge clk) begin
    if (low_enable) begin
      low_q <= low_d;
    end
    if (high_enable) begin
      placed_q <= placed_d;
    end
  end

  // Merge, emit and shift down
  comp_t [HELD-1:0] held_q;
  comp_t [CAPACITY-1:0] merged;

  // Shift down
  always_comb begin
    for (int p = 0; p < CAPACITY; p++) begin
      if (p < HELD && !take_placed[p]) begin
        merged[p] = held_q[p];
      end else begin
        merged[p] = placed_q[p];
      end
    end
  end

  // Held register
  always_ff @(posedge clk) begin
    if (held_enable) begin
      for (int p = 0; p < HELD; p++) begin
        if (held_by_held) begin
          held_q[p] <= (p + HELD < CAPACITY) ? merged[p+HELD] : '0;
        end else if (held_by_remove) begin
          held_q[p] <= (p + SPB + 2 < CAPACITY) ? merged[p+SPB+2] : '0;
        end else if (held_by_repeat) begin
          held_q[p] <= merged[p+SPB-2];
        end else if (held_by_block) begin
          held_q[p] <= merged[p+SPB];
        end else begin
          held_q[p] <= merged[p];
        end
      end
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    if (out_enable) begin
      out_data <= merged[SPB-1:0];
    end
  end

  // The two samples that a centering step removes after the emitted block
  always_ff @(posedge clk) begin
    if (held_by_remove) begin
      pair_data <= merged[SPB+:2];
    end
  end

endmodule
