// LLR gains of both configuration copies for one polarization, and the level
// products c·u·G that the lanes add to their coordinate products. The mantissa
// reciprocal times 4u comes from a constant table per format read in two
// selections, and the rounding shift is split into a selection and an add.
module fd_demapper_gain
  import fd_pkg::*;
  import fd_demapper_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      in_valid,
    input  logic         [POSITION_W-1:0]             in_position,
    /* verilator lint_off UNUSEDSIGNAL */
    // The top bit of a normalized mantissa is always set.
    input  logic         [MANTISSA_W-1:0]             in_mantissa,
    /* verilator lint_on UNUSEDSIGNAL */
    input  copy_fields_t [           1:0]             in_copy,
    output logic         [           1:0][GAIN_W-1:0] gain,
    output level_set_t   [           1:0]             level
);

  // Local sizes
  localparam int COPIES = 2;
  localparam int FORMATS = 3;
  localparam int ROWS = 8;
  localparam int COLUMNS = 16;
  localparam int SHIFT_W = 7;
  localparam int STEP_W = 4;
  localparam int FIELDS_STAGES = GAIN_LAT;
  localparam logic [VALUE_W-1:0] STEP_LIMIT = VALUE_W'((1 << (GAIN_W + 1)) - 1);

  // Value types
  typedef logic [VALUE_W-1:0] value_t;
  typedef logic signed [SHIFT_W-1:0] shift_t;
  typedef value_t [FORMATS-1:0][ROWS-1:0][COLUMNS-1:0] value_table_t;

  // 4u · RP[n] table, n = 128 … 255
  function automatic value_table_t value_table();
    value_table_t table_value;
    for (int format = 0; format < FORMATS; format++) begin
      for (int mantissa = 128; mantissa < 256; mantissa++) begin
        table_value[format][(mantissa>>4)&7][mantissa&15] =
            VALUE_W'(4 * grid_unit(2'(format)) * int'(recip_rounded(mantissa)));
      end
    end
    return table_value;
  endfunction

  localparam value_table_t VALUE_TABLE = value_table();

  // Level products per G
  function automatic int level_factor(logic [1:0] format, int index);
    int factor[LEVEL_PRODUCTS] = '{2, 4, 6, 10, 12};
    if (format == FMT_16QAM) return (index == LEVEL_2) ? 2 * UNIT_16QAM : 0;
    if (format == FMT_64QAM) return factor[index] * UNIT_64QAM;
    return 0;
  endfunction

  // Stage valids
  logic [GAIN_LAT-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[GAIN_LAT-2:0], in_valid};
    end
  end

  // Copy fields alongside
  copy_fields_t [COPIES-1:0] fields_q[FIELDS_STAGES];

  // Field pipeline
  always_ff @(posedge clk) begin
    if (in_valid) begin
      fields_q[0] <= in_copy;
    end
    for (int stage = 1; stage < FIELDS_STAGES; stage++) begin
      if (valid_q[stage-1]) begin
        fields_q[stage] <= fields_q[stage-1];
      end
    end
  end

  // Stage 1 rows and exponent
  value_t [COPIES-1:0][ROWS-1:0] row_q1;
  logic [2:0] row_select_q1;
  shift_t [COPIES-1:0] shift_q1;

  // Row selection register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        for (int row = 0; row < ROWS; row++) begin
          unique case (in_copy[copy].format)
            FMT_16QAM: row_q1[copy][row] <= VALUE_TABLE[FMT_16QAM][row][in_mantissa[3:0]];
            FMT_64QAM: row_q1[copy][row] <= VALUE_TABLE[FMT_64QAM][row][in_mantissa[3:0]];
            default:   row_q1[copy][row] <= VALUE_TABLE[FMT_QPSK][row][in_mantissa[3:0]];
          endcase
        end
        shift_q1[copy] <= SHIFT_W'(in_position) - SHIFT_W'(MANTISSA_W - 1)
            - SHIFT_W'(in_copy[copy].llr_shift);
      end
      row_select_q1 <= in_mantissa[6:4];
    end
  end

  // Stage 2 value and shift
  value_t [COPIES-1:0] value_q2;
  logic [COPIES-1:0][STEP_W-1:0] step_q2;
  logic [COPIES-1:0] clamp_q2;

  // Value register
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        value_q2[copy] <= row_q1[copy][row_select_q1];
        step_q2[copy]  <= STEP_W'(shift_q1[copy] - shift_t'(1));
        // The value is at least 4 * 112 * 257, so no left shift fits the gain.
        clamp_q2[copy] <= shift_q1[copy] <= 0;
      end
    end
  end

  // Stage 3 right shift
  value_t [COPIES-1:0] step_q3;
  logic   [COPIES-1:0] clamp_q3;

  // Shift register
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        step_q3[copy]  <= value_q2[copy] >> step_q2[copy];
        clamp_q3[copy] <= clamp_q2[copy];
      end
    end
  end

  // Stage 4 round and clamp
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        if (clamp_q3[copy] || (step_q3[copy] >= STEP_LIMIT)) begin
          gain[copy] <= '1;
        end else begin
          gain[copy] <= GAIN_W'((step_q3[copy] + value_t'(1)) >> 1);
        end
      end
    end
  end

  // Stage 5 level products
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        for (int index = 0; index < LEVEL_PRODUCTS; index++) begin
          level[copy][index] <= LEVEL_W'(gain[copy]) *
              LEVEL_W'(level_factor(fields_q[FIELDS_STAGES-1][copy].format, index));
        end
      end
    end
  end

endmodule
