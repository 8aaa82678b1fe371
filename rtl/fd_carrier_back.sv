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
    input  logic                              clk,
    input  logic                              rst_n,
    // Block CPR_BACK_BLOCKS earlier is read in the same cycle
    input  logic                              in_valid,
    input  logic                              in_read,
    input  logic         [POSITION_W-1:0]     in_position,
    input  back_lane_t   [LANES-1:0]          in_lane,
    input  logic signed  [FREQ_SUM_W-1:0]     in_freq,
    output logic                              out_valid,
    output cplx_t        [LANES-1:0]          out_symbol_x,
    output cplx_t        [LANES-1:0]          out_symbol_y,
    output cplx_t        [LANES-1:0]          out_error_x,
    output cplx_t        [LANES-1:0]          out_error_y,
    output logic                              out_slip_x,
    output logic                              out_slip_y,
    output logic signed  [FREQ_SUM_W-1:0]     out_freq
);

  // Correction line sizes
  localparam int DEPTH = CPR_BACK_BLOCKS + 2;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int RECORDS = SLIP_RECORDS;
  localparam int COUNT_W = $clog2(LANES + 1);
  localparam int HALF = 1 << (POSITION_W - 1);

  // Line and record types
  typedef logic [ADDR_W-1:0] addr_t;

  typedef struct packed {
    logic [POSITION_W-1:0] position;
    logic [FREQ_SUM_W-1:0] freq;
    back_lane_t [LANES-1:0] lane;
  } line_word_t;

  typedef struct packed {
    logic [POSITION_W-1:0] ref_position;
    logic [POSITION_W-1:0] crossing;
    logic [1:0] turns;
  } record_t;

  typedef struct packed {
    logic valid;
    logic [SLIP_AGE_W-1:0] age;
    record_t record;
  } record_slot_t;

  // Address wrap
  function automatic addr_t next_addr(addr_t address);
    return (address == addr_t'(DEPTH - 1)) ? '0 : address + addr_t'(1);
  endfunction

  // Position a not before b
  function automatic logic not_before(logic [POSITION_W-1:0] a, logic [POSITION_W-1:0] b);
    logic [POSITION_W-1:0] distance;
    distance = a - b;
    return distance < POSITION_W'(HALF);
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
      read_addr_q <= '0;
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

  // Slip records of written block
  logic [1:0][LANES-1:0] slip;
  record_t [1:0][LANES-1:0] lane_record;
  logic [1:0] compact_valid;
  logic [1:0][COUNT_W-1:0] compact_count;
  logic [1:0][REFS-1:0] compact_keep;
  logic [1:0][REFS-1:0][$bits(record_t)-1:0] compact_data;

  // Slip records per lane
  for (genvar pol = 0; pol < 2; pol++) begin : g_records
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      /* verilator lint_off UNUSEDSIGNAL */
      // The slip bit leaves with the line word
      slip_lane_t found;
      /* verilator lint_on UNUSEDSIGNAL */

      assign found = (pol == 0) ? in_lane[lane].slip_x : in_lane[lane].slip_y;
      assign slip[pol][lane] = found.correction;
      assign lane_record[pol][lane] = '{
              ref_position: in_position + POSITION_W'(lane),
              crossing: found.crossing,
              turns: found.turns
          };
    end

    // Record compaction
    fd_compact #(
        .ITEMS    (LANES),
        .OUT_ITEMS(REFS),
        .WIDTH    ($bits(record_t))
    ) u_compact (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_keep  (slip[pol]),
        .in_data  (lane_record[pol]),
        .out_valid(compact_valid[pol]),
        .out_count(compact_count[pol]),
        .out_keep (compact_keep[pol]),
        .out_data (compact_data[pol])
    );
  end

  // Record window, newest at the top. A record ages by one per written block
  // and leaves once no block still to be read can reach it, so a wrapped
  // position never meets an old record.
  record_slot_t [1:0][RECORDS-1:0] window_q;

  // Record window update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
    end else begin
      for (int pol = 0; pol < 2; pol++) begin
        if (compact_valid[pol]) begin
          record_slot_t [RECORDS+REFS-1:0] joined;
          for (int slot = 0; slot < RECORDS; slot++) begin
            joined[slot] = window_q[pol][slot];
            if (window_q[pol][slot].age == SLIP_AGE_W'(CPR_BACK_BLOCKS + 1)) begin
              joined[slot].valid = 1'b0;
            end else begin
              joined[slot].age = window_q[pol][slot].age + SLIP_AGE_W'(1);
            end
          end
          for (int slot = 0; slot < REFS; slot++) begin
            joined[RECORDS+slot] = '{
                valid: compact_keep[pol][slot],
                age: '0,
                record: record_t'(compact_data[pol][slot])
            };
          end
          // Kept slots first
          for (int count = 0; count <= REFS; count++) begin
            if (compact_count[pol] == COUNT_W'(count)) begin
              window_q[pol] <= joined[count+:RECORDS];
            end
          end
        end
      end
    end
  end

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

  // Lane corrections in two stages. The records are first made relative to the
  // block, so that each lane compares them with a constant offset.
  typedef struct packed {
    logic valid;
    logic [POSITION_W-1:0] crossing;
    logic [POSITION_W-1:0] ref_position;
    logic [1:0] turns;
  } relative_t;

  // Correction stages
  logic relative_valid_q;
  logic check_valid_q;
  line_word_t relative_word_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Block position no longer needed
  line_word_t check_word_q;
  /* verilator lint_on UNUSEDSIGNAL */
  relative_t [1:0][RECORDS-1:0] relative_q;
  logic [1:0][LANES-1:0][1:0] turns_q;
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

  // Relative records
  always_ff @(posedge clk) begin
    if (read_valid_q[ALIGN]) begin
      relative_word_q <= aligned_word;
      for (int pol = 0; pol < 2; pol++) begin
        for (int slot = 0; slot < RECORDS; slot++) begin
          relative_q[pol][slot] <= '{
              valid: window_q[pol][slot].valid,
              crossing: window_q[pol][slot].record.crossing - aligned_word.position,
              ref_position: window_q[pol][slot].record.ref_position - aligned_word.position,
              turns: window_q[pol][slot].record.turns
          };
        end
      end
    end
  end

  // Record checks per lane
  always_ff @(posedge clk) begin
    if (relative_valid_q) begin
      check_word_q <= relative_word_q;
      for (int pol = 0; pol < 2; pol++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          logic [1:0] turns;
          turns = '0;
          for (int slot = 0; slot < RECORDS; slot++) begin
            if (relative_q[pol][slot].valid
                && not_before(POSITION_W'(lane), relative_q[pol][slot].crossing)
                && not_before(relative_q[pol][slot].ref_position, POSITION_W'(lane))) begin
              turns = turns | relative_q[pol][slot].turns;
            end
          end
          turns_q[pol][lane] <= turns;
        end
      end
    end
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
        out_error_x[lane] <= check_word_q.lane[lane].error_x;
        out_error_y[lane] <= check_word_q.lane[lane].error_y;
      end
      out_freq <= check_word_q.freq;
      out_slip_x <= 1'b0;
      out_slip_y <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (check_word_q.lane[lane].slip_x.slip) out_slip_x <= 1'b1;
        if (check_word_q.lane[lane].slip_y.slip) out_slip_y <= 1'b1;
      end
    end
  end

endmodule
