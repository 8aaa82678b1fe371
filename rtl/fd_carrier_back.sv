// Slip correction of carrier recovery. Each finished block waits
// CPR_BACK_BLOCKS blocks in the correction line, by which time the reference
// after each of its symbols has been checked. Slips found meanwhile are kept in
// a short window of records (reference position, crossing point, quarter
// turns). A lane between a record's crossing point and its reference leaves
// turned back by the record's quarter turns. The block's frequency sum travels
// with it.
module fd_carrier_back
  import fd_pkg::*;
  import fd_carrier_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // Block CPR_BACK_BLOCKS earlier is read in the same cycle
    input  logic                         in_valid,
    input  logic                         in_read,
    input  logic        [POSITION_W-1:0] in_position,
    input  back_lane_t  [     LANES-1:0] in_lane,
    input  logic signed [FREQ_SUM_W-1:0] in_freq,
    output logic                         out_valid,
    output cplx_t       [     LANES-1:0] out_symbol_x,
    output cplx_t       [     LANES-1:0] out_symbol_y,
    output cplx_t       [     LANES-1:0] out_error_x,
    output cplx_t       [     LANES-1:0] out_error_y,
    output logic                         out_slip_x,
    output logic                         out_slip_y,
    output logic signed [FREQ_SUM_W-1:0] out_freq
);

  // Correction line sizes
  localparam int DEPTH = CPR_BACK_BLOCKS + 2;
  localparam int ADDR_W = $clog2(DEPTH);

  // Line and record types
  typedef logic [ADDR_W-1:0] addr_t;

  typedef struct packed {
    logic [POSITION_W-1:0]  position;
    logic [FREQ_SUM_W-1:0]  freq;
    back_lane_t [LANES-1:0] lane;
  } line_word_t;

  // Address wrap
  function automatic addr_t next_addr(addr_t address);
    return (address == addr_t'(DEPTH - 1)) ? '0 : address + addr_t'(1);
  endfunction

  // Saturating quarter turns back
  function automatic cplx_t quarter_turns(cplx_t value, logic [1:0] turns);
    cplx_t result;
    result = value;
    for (int turn = 0; turn < 3; turn++) begin
      if (2'(turn) < turns) begin
        cplx_t previous;
        previous = result;
        result.re = (previous.im == comp_t'(-(2 ** (DATA_W - 1)))) ?
            comp_t'(2 ** (DATA_W - 1) - 1) : -previous.im;
        result.im = previous.re;
      end
    end
    return result;
  endfunction

  // Correction line
  addr_t write_addr_q;
  addr_t read_addr_q;
  line_word_t write_word;
  line_word_t read_word;

  assign write_word = '{position: in_position, freq: in_freq, lane: in_lane};

  // Correction line write address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q <= '0;
      read_addr_q  <= '0;
    end else begin
      if (in_valid) begin
        write_addr_q <= next_addr(write_addr_q);
      end
      if (in_read) begin
        read_addr_q <= next_addr(read_addr_q);
      end
    end
  end

  // Correction line RAM
  fd_ram_1r1w #(
      .WIDTH($bits(line_word_t)),
      .DEPTH(DEPTH)
  ) u_line (
      .clk         (clk),
      .write_enable(in_valid),
      .write_addr  (write_addr_q),
      .write_data  (write_word),
      .read_enable (in_read),
      .read_addr   (read_addr_q),
      .read_data   (read_word)
  );

  // Read word aligned with records
  localparam int ALIGN = COMPACT_LAT;

  // Read alignment
  logic [ALIGN:0] read_valid_q;
  line_word_t read_word_q[1:ALIGN];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[ALIGN-1:0], in_read};
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q[0]) begin
      read_word_q[1] <= read_word;
    end
    for (int stage = 2; stage <= ALIGN; stage++) begin
      if (read_valid_q[stage-1]) begin
        read_word_q[stage] <= read_word_q[stage-1];
      end
    end
  end

  // Lane corrections in two stages, the record bounds and then the lane checks
  logic relative_valid_q;
  logic check_valid_q;
  line_word_t relative_word_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Block position no longer needed
  line_word_t check_word_q;
  /* verilator lint_on UNUSEDSIGNAL */
  line_word_t aligned_word;

  assign aligned_word = read_word_q[ALIGN];

  // Correction stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      relative_valid_q <= 1'b0;
      check_valid_q <= 1'b0;
    end else begin
      relative_valid_q <= read_valid_q[ALIGN];
      check_valid_q <= relative_valid_q;
    end
  end

  // Correction stage words
  always_ff @(posedge clk) begin
    if (read_valid_q[ALIGN]) begin
      relative_word_q <= aligned_word;
    end
    if (relative_valid_q) begin
      check_word_q <= relative_word_q;
    end
  end

  // Slip records per polarization
  logic [1:0][LANES-1:0] correction;
  back_record_t [1:0][LANES-1:0] lane_record;
  logic [1:0][LANES-1:0][1:0] turns_q;

  for (genvar pol = 0; pol < 2; pol++) begin : g_records
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      /* verilator lint_off UNUSEDSIGNAL */
      // The slip bit leaves with the line word
      slip_lane_t found;
      /* verilator lint_on UNUSEDSIGNAL */

      assign found = (pol == 0) ? in_lane[lane].slip_x : in_lane[lane].slip_y;
      assign correction[pol][lane] = found.correction;
      assign lane_record[pol][lane] = '{
              ref_position: in_position + POSITION_W'(lane),
              crossing: found.crossing,
              turns: found.turns
          };
    end

    fd_carrier_back_records u_records (
        .clk             (clk),
        .rst_n           (rst_n),
        .in_valid        (in_valid),
        .in_correction   (correction[pol]),
        .in_record       (lane_record[pol]),
        .in_read         (read_valid_q[ALIGN]),
        .in_read_position(aligned_word.position),
        .in_check        (relative_valid_q),
        .out_turns       (turns_q[pol])
    );
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= check_valid_q;
    end
  end

  // Corrected symbols
  always_ff @(posedge clk) begin
    if (check_valid_q) begin
      for (int lane = 0; lane < LANES; lane++) begin
        out_symbol_x[lane] <= quarter_turns(check_word_q.lane[lane].symbol_x, turns_q[0][lane]);
        out_symbol_y[lane] <= quarter_turns(check_word_q.lane[lane].symbol_y, turns_q[1][lane]);
        out_error_x[lane]  <= check_word_q.lane[lane].error_x;
        out_error_y[lane]  <= check_word_q.lane[lane].error_y;
      end
      out_freq   <= check_word_q.freq;
      out_slip_x <= 1'b0;
      out_slip_y <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (check_word_q.lane[lane].slip_x.slip) out_slip_x <= 1'b1;
        if (check_word_q.lane[lane].slip_y.slip) out_slip_y <= 1'b1;
      end
    end
  end

endmodule
