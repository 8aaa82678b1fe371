// Header correlator for one lane offset. The 64 reduced symbols of both outputs
// are correlated against both references. A reference sign only inverts a
// two-bit level, so each correlation component is the population count of its
// low bits minus twice that of its sign bits. The squared magnitudes are
// compared with the threshold times the window energy.
module fd_framesync_offset
  import fd_pkg::*;
  import fd_framesync_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             in_valid,
    input  reduced_t       [ HEADER_LEN-1:0] window_x,
    input  reduced_t       [ HEADER_LEN-1:0] window_y,
    input  header_t                          header_x,
    input  header_t                          header_y,
    // Threshold four cycles later
    input  logic           [THRESHOLD_W-1:0] threshold,
    output offset_result_t                   result
);

  // Local sizes
  localparam int TERMS = 2 * HEADER_LEN;
  localparam int POLS = 2;
  localparam int COMPONENTS = 2;
  localparam int RE = 0;
  localparam int IM = 1;
  localparam int TREES = KINDS * COMPONENTS;
  localparam int PLANES = REDUCED_W;

  // Counted vectors per tree and plane, then large-level flags
  localparam int VECTORS = TREES * PLANES + POLS;
  localparam int ENERGY_VECTOR = TREES * PLANES;

  // Population count ranks 8, 4, 4
  localparam int RANK1 = 8;
  localparam int RANK2 = 4;
  localparam int RANK3 = TERMS / (RANK1 * RANK2);
  localparam int GROUPS1 = TERMS / RANK1;
  localparam int GROUPS2 = GROUPS1 / RANK2;
  localparam int COUNT1_W = $clog2(RANK1 + 1);
  localparam int COUNT2_W = $clog2(RANK1 * RANK2 + 1);
  localparam int COUNT3_W = $clog2(TERMS + 1);
  localparam int GROUPS1_W = $clog2(GROUPS1);
  localparam int GROUPS2_W = $clog2(GROUPS2);

  // Total widths
  localparam int TOTAL_W = COUNT3_W + 1;
  localparam int ENERGY_W = COUNT3_W;
  localparam int SQUARE_W = 2 * (TOTAL_W - 1);
  localparam int PRODUCT_W = THRESHOLD_W + ENERGY_W;

  // Kind polarizations, 1 for Y
  localparam logic [KINDS-1:0] KIND_POL = 4'b0110;
  localparam logic [KINDS-1:0] KIND_REF = 4'b1010;

  // Each level v stands for 2v + 1, so c / 2 is the level sum plus 64 and E / 8
  // is the count of large levels plus 16.
  localparam int HALF_OFFSET = TERMS / 2;
  localparam int ENERGY_OFFSET = TERMS / 8;

  // Quadrature term mask
  localparam logic [TERMS-1:0] QUADRATURE_MASK = {HEADER_LEN{2'b10}};

  // Total type
  typedef logic signed [TOTAL_W-1:0] total_t;

  // Window and references
  reduced_t [POLS-1:0][HEADER_LEN-1:0] window;
  header_t [POLS-1:0] header;
  logic [POLS-1:0][PLANES-1:0][TERMS-1:0] in_phase_first;
  logic [POLS-1:0][PLANES-1:0][TERMS-1:0] quadrature_first;
  logic [VECTORS-1:0][TERMS-1:0] vector;
  logic [VECTORS-1:0][GROUPS1-1:0][COUNT1_W-1:0] count1;
  logic [VECTORS-1:0][GROUPS2-1:0][COUNT2_W-1:0] count2;
  logic [VECTORS-1:0][COUNT3_W-1:0] count3;
  logic [KINDS-1:0][QUADRANT_W-1:0] quadrant;
  logic [KINDS-1:0] hit;

  // Stage registers
  logic valid_q2;
  logic valid_q3;
  logic valid_q4;
  logic valid_q5;
  logic valid_q6;
  logic [VECTORS-1:0][GROUPS1-1:0][COUNT1_W-1:0] count_q2;
  logic [VECTORS-1:0][GROUPS2-1:0][COUNT2_W-1:0] count_q3;
  logic [VECTORS-1:0][COUNT3_W-1:0] count_q4;
  total_t [KINDS-1:0][COMPONENTS-1:0] half_q5;
  logic [POLS-1:0][ENERGY_W-1:0] energy_q5;
  logic [KINDS-1:0][COMPONENTS-1:0][SQUARE_W-1:0] square_q6;
  logic [POLS-1:0][PRODUCT_W-1:0] limit_q6;
  logic [KINDS-1:0][QUADRANT_W-1:0] quadrant_q6;

  // Polarization views
  assign window[0] = window_x;
  assign window[1] = window_y;
  assign header[0] = header_x;
  assign header[1] = header_y;

  // Term planes, I or Q first
  // Terms 2j and 2j + 1 are the in-phase and quadrature parts of symbol j.
  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int plane = 0; plane < PLANES; plane++) begin
        for (int symbol = 0; symbol < HEADER_LEN; symbol++) begin
          in_phase_first[pol][plane][2*symbol] = window[pol][symbol].re[plane];
          in_phase_first[pol][plane][2*symbol+1] = window[pol][symbol].im[plane];
          quadrature_first[pol][plane][2*symbol] = window[pol][symbol].im[plane];
          quadrature_first[pol][plane][2*symbol+1] = window[pol][symbol].re[plane];
        end
      end
    end
  end

  // Signed terms. Tree 2k + c is component c of kind k, and inverting a level v
  // negates 2v + 1. The quadrature component takes the reference's quadrature sign inverted.
  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int plane = 0; plane < PLANES; plane++) begin
        vector[PLANES*(2*kind+RE)+plane] = in_phase_first[KIND_POL[kind]][plane]
            ^ header[KIND_REF[kind]];
        vector[PLANES*(2*kind+IM)+plane] = quadrature_first[KIND_POL[kind]][plane]
            ^ header[KIND_REF[kind]] ^ QUADRATURE_MASK;
      end
    end
    for (int pol = 0; pol < POLS; pol++) begin
      vector[ENERGY_VECTOR+pol] = in_phase_first[pol][1] ^ in_phase_first[pol][0];
    end
  end

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
      valid_q4 <= 1'b0;
      valid_q5 <= 1'b0;
      valid_q6 <= 1'b0;
    end else begin
      valid_q2 <= in_valid;
      valid_q3 <= valid_q2;
      valid_q4 <= valid_q3;
      valid_q5 <= valid_q4;
      valid_q6 <= valid_q5;
    end
  end

  // Counts of 8 bits
  always_comb begin
    for (int index = 0; index < VECTORS * GROUPS1; index++) begin
      int vector_index;
      int group;
      vector_index = index >> GROUPS1_W;
      group = index & (GROUPS1 - 1);
      count1[vector_index][group] = '0;
      for (int term = 0; term < RANK1; term++) begin
        count1[vector_index][group] = count1[vector_index][group]
            + COUNT1_W'(vector[vector_index][RANK1*group+term]);
      end
    end
  end

  // Rank 1 register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      count_q2 <= count1;
    end
  end

  // Counts of 32 bits
  always_comb begin
    for (int index = 0; index < VECTORS * GROUPS2; index++) begin
      int vector_index;
      int group;
      vector_index = index >> GROUPS2_W;
      group = index & (GROUPS2 - 1);
      count2[vector_index][group] = '0;
      for (int term = 0; term < RANK2; term++) begin
        count2[vector_index][group] = count2[vector_index][group]
            + COUNT2_W'(count_q2[vector_index][RANK2*group+term]);
      end
    end
  end

  // Rank 2 register
  always_ff @(posedge clk) begin
    if (valid_q2) begin
      count_q3 <= count2;
    end
  end

  // Counts of 128 bits
  always_comb begin
    for (int vector_index = 0; vector_index < VECTORS; vector_index++) begin
      count3[vector_index] = '0;
      for (int term = 0; term < RANK3; term++) begin
        count3[vector_index] = count3[vector_index] + COUNT3_W'(count_q3[vector_index][term]);
      end
    end
  end

  // Rank 3 register
  always_ff @(posedge clk) begin
    if (valid_q3) begin
      count_q4 <= count3;
    end
  end

  // Half correlation and energy
  always_ff @(posedge clk) begin
    if (valid_q4) begin
      for (int tree = 0; tree < TREES; tree++) begin
        half_q5[tree>>1][tree&1] <= TOTAL_W'(HALF_OFFSET)
            + TOTAL_W'(count_q4[PLANES*tree]) - (TOTAL_W'(count_q4[PLANES*tree+1]) << 1);
      end
      for (int pol = 0; pol < POLS; pol++) begin
        energy_q5[pol] <= ENERGY_W'(ENERGY_OFFSET) + count_q4[ENERGY_VECTOR+pol];
      end
    end
  end

  // Quadrant from c.re -/+ c.im
  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      logic signed [TOTAL_W:0] difference;
      logic signed [TOTAL_W:0] sum;
      difference = (TOTAL_W + 1)'(half_q5[kind][RE]) - (TOTAL_W + 1)'(half_q5[kind][IM]);
      sum = (TOTAL_W + 1)'(half_q5[kind][RE]) + (TOTAL_W + 1)'(half_q5[kind][IM]);
      quadrant[kind] = {sum[TOTAL_W], difference[TOTAL_W] ^ sum[TOTAL_W]};
    end
  end

  // Squares and threshold times energy
  always_ff @(posedge clk) begin
    if (valid_q5) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        for (int component = 0; component < COMPONENTS; component++) begin
          square_q6[kind][component] <= SQUARE_W'(
              half_q5[kind][component] * half_q5[kind][component]);
        end
      end
      for (int pol = 0; pol < POLS; pol++) begin
        limit_q6[pol] <= threshold * energy_q5[pol];
      end
      quadrant_q6 <= quadrant;
    end
  end

  // Hit if 2|c|^2 > threshold * E
  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      logic [SQUARE_W:0] magnitude;
      magnitude = (SQUARE_W + 1)'(square_q6[kind][RE]) + (SQUARE_W + 1)'(square_q6[kind][IM]);
      hit[kind] = magnitude > (SQUARE_W + 1)'(limit_q6[KIND_POL[kind]]);
    end
  end

  // Result register
  always_ff @(posedge clk) begin
    if (valid_q6) begin
      result.hit <= hit;
      result.quadrant <= quadrant_q6;
    end
  end

endmodule
