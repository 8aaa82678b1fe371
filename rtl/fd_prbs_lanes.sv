// Known-symbol PRBS bits of every lane of a block for one polarization. The
// generator state at frame index i is A^(2i) applied to the seed, so we reach
// lane 0 with fourteen conditional constant-matrix steps and each lane then
// applies its own A^(2l). A lane past a frame start uses the seed moved back by
// one step, because the period is 2^15 - 1 and A^(-32768) = A^(-1).
module fd_prbs_lanes
  import fd_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    input  logic [INDEX_W-1:0]             in_index,
    input  logic [  LANES-1:0]             in_epoch,
    input  logic [        1:0][PRBS_W-1:0] in_seed,
    output logic                           out_valid,
    output logic [  LANES-1:0]             out_bit_re,
    output logic [  LANES-1:0]             out_bit_im
);

  // Local sizes
  localparam int STAGES = 5;
  localparam int COPIES = 2;
  localparam int PARTS = 2;
  localparam int STARTS = PARTS * COPIES;
  localparam int JUMP_SPLIT_1 = 5;
  localparam int JUMP_SPLIT_2 = 10;

  typedef logic [PRBS_W-1:0] state_t;
  // Row r taps output bit r
  typedef logic [PRBS_W-1:0][PRBS_W-1:0] matrix_t;

  // Generator step matrix
  function automatic matrix_t matrix_step();
    matrix_t step_matrix;
    step_matrix = '0;
    step_matrix[0][PRBS_W-1] = 1'b1;
    step_matrix[0][PRBS_W-2] = 1'b1;
    for (int row = 1; row < PRBS_W; row++) begin
      step_matrix[row][row-1] = 1'b1;
    end
    return step_matrix;
  endfunction

  // Matrix helpers
  function automatic matrix_t matrix_product(matrix_t left, matrix_t right);
    matrix_t product;
    product = '0;
    for (int row = 0; row < PRBS_W; row++) begin
      for (int inner = 0; inner < PRBS_W; inner++) begin
        if (left[row][inner]) begin
          product[row] = product[row] ^ right[inner];
        end
      end
    end
    return product;
  endfunction

  function automatic matrix_t matrix_power(int exponent);
    matrix_t result;
    matrix_t square;
    int remaining;
    result = '0;
    for (int row = 0; row < PRBS_W; row++) begin
      result[row][row] = 1'b1;
    end
    square = matrix_step();
    remaining = exponent;
    while (remaining > 0) begin
      if (remaining % 2 == 1) begin
        result = matrix_product(result, square);
      end
      square = matrix_product(square, square);
      remaining = remaining / 2;
    end
    return result;
  endfunction

  function automatic state_t matrix_apply(matrix_t matrix, state_t state);
    state_t result;
    for (int row = 0; row < PRBS_W; row++) begin
      result[row] = ^(matrix[row] & state);
    end
    return result;
  endfunction

  // Stage valids
  logic [STAGES-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[STAGES-1];

  // Stage 1 start states
  logic   [INDEX_W-1:0] index_q[STAGES-1];
  logic   [  LANES-1:0] epoch_q[STAGES-1];
  state_t [ STARTS-1:0] start_q[STAGES-1];

  // Stage 1 register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      index_q[0] <= in_index;
      epoch_q[0] <= in_epoch;
      for (int copy = 0; copy < COPIES; copy++) begin
        start_q[0][copy] <= in_seed[copy];
        start_q[0][COPIES+copy] <= {
          in_seed[copy][0] ^ in_seed[copy][PRBS_W-1], in_seed[copy][PRBS_W-1:1]
        };
      end
    end
  end

  // Stages 2 to 4 jumps
  for (genvar stage = 1; stage < STAGES - 1; stage++) begin : g_jump_stage
    localparam int FIRST_BIT = (stage == 1) ? 0 : (stage == 2) ? JUMP_SPLIT_1 : JUMP_SPLIT_2;
    localparam int LAST_BIT = (stage == 1) ? JUMP_SPLIT_1 : (stage == 2) ? JUMP_SPLIT_2 : INDEX_W;

    // Jump network
    state_t [LAST_BIT-FIRST_BIT:0][STARTS-1:0] jumped;

    assign jumped[0] = start_q[stage-1];

    for (genvar bit_index = FIRST_BIT; bit_index < LAST_BIT; bit_index++) begin : g_bit
      localparam matrix_t JUMP = matrix_power(2 ** (bit_index + 1));

      for (genvar start = 0; start < STARTS; start++) begin : g_start
        assign jumped[bit_index-FIRST_BIT+1][start] = index_q[stage-1][bit_index] ? matrix_apply(
            JUMP, jumped[bit_index-FIRST_BIT][start]
        ) : jumped[bit_index-FIRST_BIT][start];
      end
    end

    // Jump stage register
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        index_q[stage] <= index_q[stage-1];
        epoch_q[stage] <= epoch_q[stage-1];
        start_q[stage] <= jumped[LAST_BIT-FIRST_BIT];
      end
    end
  end

  // Stage 5: lane bits
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam matrix_t LANE_MATRIX = matrix_power(2 * lane);
    localparam state_t TAPS_RE = LANE_MATRIX[PRBS_W-1] ^ LANE_MATRIX[PRBS_W-2];
    localparam state_t TAPS_IM = LANE_MATRIX[PRBS_W-2] ^ LANE_MATRIX[PRBS_W-3];

    // Lane frames
    logic [INDEX_W:0] frame_index;
    logic next_frame;
    state_t state;

    assign frame_index = {1'b0, index_q[STAGES-2]} + (INDEX_W + 1)'(lane);
    assign next_frame = frame_index[INDEX_W];
    assign state = start_q[STAGES-2][{next_frame, epoch_q[STAGES-2][lane]}];

    // Output register
    always_ff @(posedge clk) begin
      if (valid_q[STAGES-2]) begin
        out_bit_re[lane] <= ^(TAPS_RE & state);
        out_bit_im[lane] <= ^(TAPS_IM & state);
      end
    end
  end

endmodule
