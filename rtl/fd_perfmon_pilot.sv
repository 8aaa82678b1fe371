// Pilot measurements of one polarization. Pilots are at least 16 symbols
// apart, so each aligned group of 16 lanes holds one pilot at most, and an OR
// over the masked lanes picks it. We then form the error against the known
// QPSK point, the decision error, the squares and the energies per group,
// and add the groups up in two registered stages.
module fd_perfmon_pilot
  import fd_pkg::*;
  import fd_perfmon_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  cplx_t       [LANES-1:0] in_symbol,
    input  logic        [LANES-1:0] in_pilot,
    input  logic        [LANES-1:0] in_bit_re,
    input  logic        [LANES-1:0] in_bit_im,
    output logic                    out_valid,
    output pilot_sums_t             out_sums
);

  localparam int STAGES = 6;
  localparam int QUAD = 4;

  typedef logic signed [ERROR_W-1:0] error_t;
  typedef logic [SQUARE_W-1:0] square_t;
  typedef logic [ENERGY_W-1:0] energy_t;
  typedef logic [BLOCK_ENERGY_W-1:0] block_energy_t;
  typedef logic [BLOCK_COUNT_W-1:0] block_count_t;

  typedef struct packed {
    cplx_t symbol;
    logic  bit_re;
    logic  bit_im;
    logic  pilot;
  } selected_t;

  typedef struct packed {
    error_t symbol_re;
    error_t symbol_im;
    error_t error_re;
    error_t error_im;
    logic   pilot;
    logic   decision_error;
  } error_stage_t;

  typedef struct packed {
    square_t symbol_re;
    square_t symbol_im;
    square_t error_re;
    square_t error_im;
    logic pilot;
    logic decision_error;
  } square_stage_t;

  // Valids
  logic [STAGES-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[STAGES-1];

  // Stage 1: pilot of each group
  selected_t [PILOT_GROUPS-1:0] selected;
  selected_t [PILOT_GROUPS-1:0] selected_q1;

  always_comb begin
    for (int group = 0; group < PILOT_GROUPS; group++) begin
      selected[group] = '0;
      for (int slot = 0; slot < PILOT_GROUP; slot++) begin
        if (in_pilot[group*PILOT_GROUP+slot]) begin
          selected[group].symbol = selected[group].symbol | in_symbol[group*PILOT_GROUP+slot];
          selected[group].bit_re = selected[group].bit_re | in_bit_re[group*PILOT_GROUP+slot];
          selected[group].bit_im = selected[group].bit_im | in_bit_im[group*PILOT_GROUP+slot];
          selected[group].pilot  = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      selected_q1 <= selected;
    end
  end

  // Stage 2: error against the known point and decision error
  error_stage_t [PILOT_GROUPS-1:0] errors;
  error_stage_t [PILOT_GROUPS-1:0] errors_q2;

  always_comb begin
    for (int group = 0; group < PILOT_GROUPS; group++) begin
      errors[group].symbol_re = error_t'(selected_q1[group].symbol.re);
      errors[group].symbol_im = error_t'(selected_q1[group].symbol.im);
      errors[group].error_re  = '0;
      errors[group].error_im  = '0;
      if (selected_q1[group].pilot) begin
        errors[group].error_re = selected_q1[group].bit_re ?
            errors[group].symbol_re + error_t'(UNIT_QPSK) :
            errors[group].symbol_re - error_t'(UNIT_QPSK);
        errors[group].error_im = selected_q1[group].bit_im ?
            errors[group].symbol_im + error_t'(UNIT_QPSK) :
            errors[group].symbol_im - error_t'(UNIT_QPSK);
      end
      errors[group].pilot = selected_q1[group].pilot;
      errors[group].decision_error = selected_q1[group].pilot &&
          ((selected_q1[group].symbol.re[DATA_W-1] != selected_q1[group].bit_re) ||
           (selected_q1[group].symbol.im[DATA_W-1] != selected_q1[group].bit_im));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      errors_q2 <= errors;
    end
  end

  // Stage 3: squares
  square_stage_t [PILOT_GROUPS-1:0] squares_q3;

  // The square of a 13-bit pilot error is below 2^23, so its top bits are always 0
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic square_t square(error_t value);
    logic signed [2*ERROR_W-1:0] product;
    product = value * value;
    return square_t'(product);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int group = 0; group < PILOT_GROUPS; group++) begin
        squares_q3[group].symbol_re <= square(errors_q2[group].symbol_re);
        squares_q3[group].symbol_im <= square(errors_q2[group].symbol_im);
        squares_q3[group].error_re <= square(errors_q2[group].error_re);
        squares_q3[group].error_im <= square(errors_q2[group].error_im);
        squares_q3[group].pilot <= errors_q2[group].pilot;
        squares_q3[group].decision_error <= errors_q2[group].decision_error;
      end
    end
  end

  // Stage 4: energies per group
  energy_t [PILOT_GROUPS-1:0] signal_q4;
  energy_t [PILOT_GROUPS-1:0] error_q4;
  logic [PILOT_GROUPS-1:0] pilot_q4;
  logic [PILOT_GROUPS-1:0] decision_error_q4;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int group = 0; group < PILOT_GROUPS; group++) begin
        signal_q4[group] <= energy_t'(squares_q3[group].symbol_re) +
            energy_t'(squares_q3[group].symbol_im);
        error_q4[group] <= energy_t'(squares_q3[group].error_re) +
            energy_t'(squares_q3[group].error_im);
        pilot_q4[group] <= squares_q3[group].pilot;
        decision_error_q4[group] <= squares_q3[group].decision_error;
      end
    end
  end

  // Stage 5: sums of four groups
  pilot_sums_t [PILOT_QUADS-1:0] quad_q5;
  pilot_sums_t [PILOT_QUADS-1:0] quad;

  always_comb begin
    for (int quad_index = 0; quad_index < PILOT_QUADS; quad_index++) begin
      quad[quad_index] = '0;
      for (int slot = 0; slot < QUAD; slot++) begin
        if (quad_index * QUAD + slot < PILOT_GROUPS) begin
          quad[quad_index].signal = quad[quad_index].signal +
              block_energy_t'(signal_q4[quad_index*QUAD+slot]);
          quad[quad_index].error = quad[quad_index].error +
              block_energy_t'(error_q4[quad_index*QUAD+slot]);
          quad[quad_index].pilots = quad[quad_index].pilots +
              block_count_t'(pilot_q4[quad_index*QUAD+slot]);
          quad[quad_index].decision_errors = quad[quad_index].decision_errors +
              block_count_t'(decision_error_q4[quad_index*QUAD+slot]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      quad_q5 <= quad;
    end
  end

  // Stage 6: block sums
  pilot_sums_t total;

  always_comb begin
    total = '0;
    for (int quad_index = 0; quad_index < PILOT_QUADS; quad_index++) begin
      total.signal = total.signal + quad_q5[quad_index].signal;
      total.error = total.error + quad_q5[quad_index].error;
      total.pilots = total.pilots + quad_q5[quad_index].pilots;
      total.decision_errors = total.decision_errors + quad_q5[quad_index].decision_errors;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      out_sums <= total;
    end
  end

endmodule
