// Coefficient generator of the dispersion compensator. A prepare pulse fills
// the idle bank with exp(j·2π·φ(k)) from the sine table, four bins per cycle.
// Each lane runs the quadratic phase of its bins as a second-order recursion
// modulo 2^32, so no multiply is needed after the set-up cycle.
module fd_cdc_coeff_gen
  import fd_pkg::*;
#(
    parameter int FFT_SIZE = FFT_N
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       ctrl_cdc_prepare,
    input  logic signed [          31:0]               beta,
    input  logic                                       target_bank,
    output logic        [FFT_SIZE/4-1:0]               write_row,
    output logic                                       write_bank,
    output logic        [           3:0][2*TRIG_W-1:0] write_coeff,
    output logic                                       bank_ready
);

  // Local sizes
  localparam int GENERATOR_LANES = 4;
  localparam int ROWS = FFT_SIZE / GENERATOR_LANES;
  localparam int ROW_W = $clog2(ROWS);
  localparam int ACCUMULATOR_W = 32;
  localparam logic [ROW_W-1:0] FIRST_ROW = ROW_W'(ROWS / 2);
  localparam logic [ROW_W-1:0] LAST_COUNT = ROW_W'(ROWS - 1);

  // Generator states
  typedef enum logic [1:0] {
    GEN_IDLE,
    GEN_SETUP,
    GEN_RUN
  } gen_state_e;

  // Lane start values, modulo 2^32
  function automatic logic [ACCUMULATOR_W-1:0] square_of_lane(input int lane);
    longint bin = longint'(lane) - longint'(FFT_SIZE) / 2;
    return ACCUMULATOR_W'(bin * bin);
  endfunction

  function automatic logic [ACCUMULATOR_W-1:0] slope_of_lane(input int lane);
    longint bin = longint'(lane) - longint'(FFT_SIZE) / 2;
    return ACCUMULATOR_W'(8 * (bin + 2));
  endfunction

  // Quarter turn per bin
  function automatic logic [ACCUMULATOR_W-1:0] delay_of_lane(input int lane);
    return ACCUMULATOR_W'(-longint'(lane) <<< 30);
  endfunction

  // Generator registers
  gen_state_e state_q;
  logic [ACCUMULATOR_W-1:0] beta_q;
  logic [ACCUMULATOR_W-1:0] step_q;
  logic [GENERATOR_LANES-1:0][ACCUMULATOR_W-1:0] phase_q;
  logic [GENERATOR_LANES-1:0][ACCUMULATOR_W-1:0] difference_q;
  logic [ROW_W-1:0] row_q;
  logic [ROW_W-1:0] count_q;
  logic [ROWS-1:0] write_row_q;
  logic write_last_q;
  logic write_bank_q;
  logic bank_ready_q;
  logic [GENERATOR_LANES-1:0][2*TRIG_W-1:0] write_coeff_q;
  logic signed [GENERATOR_LANES-1:0][TRIG_W-1:0] cosine;
  logic signed [GENERATOR_LANES-1:0][TRIG_W-1:0] sine;

  // Fill sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= GEN_IDLE;
      row_q <= '0;
      count_q <= '0;
      write_row_q <= '0;
      write_last_q <= 1'b0;
      write_bank_q <= 1'b0;
      bank_ready_q <= 1'b1;
    end else if (ctrl_cdc_prepare) begin
      state_q <= GEN_SETUP;
      write_row_q <= '0;
      write_last_q <= 1'b0;
      write_bank_q <= target_bank;
      bank_ready_q <= 1'b0;
    end else begin
      unique case (state_q)
        GEN_SETUP: begin
          state_q <= GEN_RUN;
          row_q   <= FIRST_ROW;
          count_q <= '0;
        end
        GEN_RUN: begin
          write_row_q <= ROWS'(1) << row_q;
          write_last_q <= (count_q == LAST_COUNT);
          row_q <= row_q + 1'b1;
          count_q <= count_q + 1'b1;
          if (count_q == LAST_COUNT) begin
            state_q <= GEN_IDLE;
          end
        end
        default: begin
          write_row_q  <= '0;
          write_last_q <= 1'b0;
        end
      endcase
      if (write_last_q) begin
        bank_ready_q <= 1'b1;
      end
    end
  end

  // Phase recursion
  always_ff @(posedge clk) begin
    if (ctrl_cdc_prepare) begin
      beta_q <= beta;
    end
    if (!ctrl_cdc_prepare && (state_q == GEN_SETUP)) begin
      step_q <= beta_q << 5;
      for (int lane = 0; lane < GENERATOR_LANES; lane++) begin
        phase_q[lane] <= beta_q * square_of_lane(lane) + delay_of_lane(lane);
        difference_q[lane] <= beta_q * slope_of_lane(lane);
      end
    end
    if (!ctrl_cdc_prepare && (state_q == GEN_RUN)) begin
      for (int lane = 0; lane < GENERATOR_LANES; lane++) begin
        phase_q[lane] <= phase_q[lane] + difference_q[lane];
        difference_q[lane] <= difference_q[lane] + step_q;
        write_coeff_q[lane] <= {cosine[lane], sine[lane]};
      end
    end
  end

  // Sine table
  for (genvar lane = 0; lane < GENERATOR_LANES; lane++) begin : g_trig
    fd_trig u_trig (
        .phase (phase_q[lane][ACCUMULATOR_W-1-:PHASE_W]),
        .cosine(cosine[lane]),
        .sine  (sine[lane])
    );
  end

  // Bank write outputs
  assign write_row   = write_row_q;
  assign write_bank  = write_bank_q;
  assign write_coeff = write_coeff_q;
  assign bank_ready  = bank_ready_q;

endmodule
