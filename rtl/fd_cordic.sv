// Vectoring CORDIC. A pre-rotation stage folds the left half plane onto the
// right, and each later stage runs two iterations.
module fd_cordic
  import fd_pkg::*;
#(
    parameter int IN_W = 16,
    localparam int WORK_W = IN_W + 2
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  logic signed [  IN_W-1:0] in_x,
    input  logic signed [  IN_W-1:0] in_y,
    output logic                     out_valid,
    output logic        [PHASE_W-1:0] out_phase,
    output logic        [ WORK_W-1:0] out_magnitude
);

  // Sizes and angle table
  localparam int STAGES = CORDIC_ITER / 2;
  localparam logic [PHASE_W-1:0] HALF_TURN = 16'h8000;

  typedef logic [PHASE_W-1:0] angle_table_t[CORDIC_ITER];
  localparam angle_table_t ANGLE = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5,
      16'd3,
      16'd1
  };

  // Vector type
  typedef struct packed {
    logic zero;
    logic signed [WORK_W-1:0] x;
    logic signed [WORK_W-1:0] y;
    logic [PHASE_W-1:0] phase;
  } vector_t;

  // Stage registers
  logic [STAGES:0] valid_q;
  vector_t [STAGES:0] vector_q;
  vector_t [STAGES-1:0] vector_d;

  // Left half plane fold
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= in_valid;
    end
  end

  // Pre-rotation register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      vector_q[0].zero <= (in_x == '0) && (in_y == '0);
      if (in_x < 0) begin
        vector_q[0].x     <= -WORK_W'(in_x);
        vector_q[0].y     <= -WORK_W'(in_y);
        vector_q[0].phase <= HALF_TURN;
      end else begin
        vector_q[0].x     <= WORK_W'(in_x);
        vector_q[0].y     <= WORK_W'(in_y);
        vector_q[0].phase <= '0;
      end
    end
  end

  // Two iterations per stage
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int FIRST = 2 * stage;
    localparam int SECOND = 2 * stage + 1;

    vector_t middle;

    always_comb begin
      middle = vector_q[stage];
      if (vector_q[stage].y >= 0) begin
        middle.x = vector_q[stage].x + (vector_q[stage].y >>> FIRST);
        middle.y = vector_q[stage].y - (vector_q[stage].x >>> FIRST);
        middle.phase = vector_q[stage].phase + ANGLE[FIRST];
      end else begin
        middle.x = vector_q[stage].x - (vector_q[stage].y >>> FIRST);
        middle.y = vector_q[stage].y + (vector_q[stage].x >>> FIRST);
        middle.phase = vector_q[stage].phase - ANGLE[FIRST];
      end

      vector_d[stage] = middle;
      if (middle.y >= 0) begin
        vector_d[stage].x = middle.x + (middle.y >>> SECOND);
        vector_d[stage].y = middle.y - (middle.x >>> SECOND);
        vector_d[stage].phase = middle.phase + ANGLE[SECOND];
      end else begin
        vector_d[stage].x = middle.x - (middle.y >>> SECOND);
        vector_d[stage].y = middle.y + (middle.x >>> SECOND);
        vector_d[stage].phase = middle.phase - ANGLE[SECOND];
      end
    end

    // Stage valids
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[stage+1] <= 1'b0;
      end else begin
        valid_q[stage+1] <= valid_q[stage];
      end
    end

    // Stage vector register
    always_ff @(posedge clk) begin
      if (valid_q[stage]) begin
        vector_q[stage+1] <= vector_d[stage];
      end
    end
  end

  assign out_valid = valid_q[STAGES];
  // The iterations drift on a zero input, so its angle is forced to 0.
  assign out_phase = vector_q[STAGES].zero ? '0 : vector_q[STAGES].phase;
  assign out_magnitude = vector_q[STAGES].x;

endmodule
