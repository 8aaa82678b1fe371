// Phase to cosine and sine
module fd_trig
  import fd_pkg::*;
(
    // The low phase bits are truncated, because the table holds bin centres.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [PHASE_W-1:0] phase,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed [ TRIG_W-1:0] cosine,
    output logic signed [ TRIG_W-1:0] sine
);

  // Table index width
  localparam int TABLE_INDEX_W = 10;

  // Quadrant fold
  logic [TABLE_INDEX_W-1:0] index;
  logic [1:0] quadrant;
  logic [7:0] address;
  logic signed [TRIG_W-1:0] table_sine;
  logic signed [TRIG_W-1:0] table_cosine;

  assign index = phase[PHASE_W-1-:TABLE_INDEX_W];
  assign quadrant = index[TABLE_INDEX_W-1-:2];
  assign address = index[7:0];

  // Sine table
  fd_trig_rom u_sine_rom (
      .addr (address),
      .value(table_sine)
  );

  // Cosine table
  fd_trig_rom u_cosine_rom (
      .addr (~address),
      .value(table_cosine)
  );

  // Quadrant symmetry
  always_comb begin
    unique case (quadrant)
      2'd0: begin
        cosine = table_cosine;
        sine   = table_sine;
      end
      2'd1: begin
        cosine = -table_sine;
        sine   = table_cosine;
      end
      2'd2: begin
        cosine = -table_cosine;
        sine   = -table_sine;
      end
      default: begin
        cosine = table_sine;
        sine   = -table_cosine;
      end
    endcase
  end

endmodule
