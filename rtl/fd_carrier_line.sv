// Delay line of carrier recovery. Every aligned block is written as a control
// word and a symbol word. Once CPR_FRONT_BLOCKS blocks have pushed their
// references, each further push reads the oldest control word, and the symbol
// word follows SYMBOL_READ_STAGE cycles later. The side pipeline carries the
// control fields to the pilot stage lanes and the symbol fields to the front.
module fd_carrier_line
  import fd_pkg::*;
  import fd_carrier_pkg::*;
#(
    parameter int LINE_DEPTH = 2,
    parameter int SYMBOL_READ_STAGE = 8,
    parameter int FRONT_STAGE = 10,
    parameter int LANE_FIRST_STAGE = 3,
    parameter int GROUPS = 1
) (
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  logic                                                            in_valid,
    input  control_word_t                                                   in_control,
    input  symbol_word_t                                                    in_symbol,
    input  logic                                                            in_push,
    output logic          [  FRONT_STAGE:0]                                 out_side_valid,
    output logic          [     GROUPS-1:0][FRONT_STAGE-1:LANE_FIRST_STAGE] out_lane_valid,
    output logic          [INFO_SLICES-1:0]                                 out_front_valid,
    output logic                                                            out_control_lock,
    output logic          [      LANES-1:0]                                 out_control_blind,
    output logic          [      LANES-1:0]                                 out_control_ref_mask,
    output symbol_block_t                                                   out_block,
    output logic          [    INDEX_W-1:0]                                 out_lane_index,
    output nco_tag_t                                                        out_lane_nco,
    output logic          [      LANES-1:0]                                 out_lane_blind,
    output front_side_t                                                     out_front
);

  localparam int LINE_ADDR_W = $clog2(LINE_DEPTH);
  localparam int LOOKAHEAD_W = $clog2(CPR_FRONT_BLOCKS + 1);

  // Delay line addressing
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;

  function automatic line_addr_t next_line(line_addr_t address);
    return (address == line_addr_t'(LINE_DEPTH - 1)) ? '0 : address + line_addr_t'(1);
  endfunction

  line_addr_t write_addr_q;

  // Delay line write address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q <= '0;
    end else if (in_valid) begin
      write_addr_q <= next_line(write_addr_q);
    end
  end

  // Front entry after each push
  logic [LOOKAHEAD_W-1:0] pushed_blocks_q;
  logic control_read;
  line_addr_t read_addr_q;

  assign control_read = in_push && (pushed_blocks_q == LOOKAHEAD_W'(CPR_FRONT_BLOCKS));

  // Pushed block count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_blocks_q <= '0;
      read_addr_q <= '0;
    end else begin
      if (in_push && (pushed_blocks_q != LOOKAHEAD_W'(CPR_FRONT_BLOCKS))) begin
        pushed_blocks_q <= pushed_blocks_q + LOOKAHEAD_W'(1);
      end
      if (control_read) begin
        read_addr_q <= next_line(read_addr_q);
      end
    end
  end

  control_word_t control_read_data;
  symbol_word_t symbol_read_data;
  logic symbol_read;
  line_addr_t symbol_read_addr;

  // Control word line
  fd_ram_1r1w #(
      .WIDTH($bits(control_word_t)),
      .DEPTH(LINE_DEPTH)
  ) u_control_line (
      .clk         (clk),
      .write_enable(in_valid),
      .write_addr  (write_addr_q),
      .write_data  (in_control),
      .read_enable (control_read),
      .read_addr   (read_addr_q),
      .read_data   (control_read_data)
  );

  // Symbol word line
  fd_ram_1r1w #(
      .WIDTH($bits(symbol_word_t)),
      .DEPTH(LINE_DEPTH)
  ) u_symbol_line (
      .clk         (clk),
      .write_enable(in_valid),
      .write_addr  (write_addr_q),
      .write_data  (in_symbol),
      .read_enable (symbol_read),
      .read_addr   (symbol_read_addr),
      .read_data   (symbol_read_data)
  );

  // Symbol path sideband. Stage s holds the block s cycles after the control
  // read. The tag and frame tag come back with the symbols, so only the early
  // fields travel in flops.
  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    nco_tag_t           nco;
    logic [INDEX_W-1:0] index;
    logic [LANES-1:0]   blind;
    line_addr_t         address;
  } early_t;

  // Symbol path side stages
  logic [FRONT_STAGE:0] side_valid_q;
  early_t early_q[SYMBOL_READ_STAGE];
  front_side_t late_q[SYMBOL_READ_STAGE:FRONT_STAGE];
  line_addr_t read_addr_q0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[FRONT_STAGE-1:0], control_read};
    end
  end

  // Lane valid copies. Every group of eight lanes has its own pipeline, so
  // one flop enables one group's lane registers. The synthesis flow keeps
  // every *_replica_q flop apart.
  logic [GROUPS-1:0][FRONT_STAGE-1:LANE_FIRST_STAGE] lane_valid_replica_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_replica_q <= '0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        lane_valid_replica_q[group] <= {
          lane_valid_replica_q[group][FRONT_STAGE-2:LANE_FIRST_STAGE],
          side_valid_q[LANE_FIRST_STAGE-1]
        };
      end
    end
  end

  // Front valid copies, one per lane information slice
  logic [INFO_SLICES-1:0] front_valid_replica_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_valid_replica_q <= '0;
    end else begin
      front_valid_replica_q <= {INFO_SLICES{side_valid_q[FRONT_STAGE-1]}};
    end
  end

  // Delay line read address
  always_ff @(posedge clk) begin
    if (control_read) begin
      read_addr_q0 <= read_addr_q;
    end
  end

  // Early side fields
  always_comb begin
    early_q[0] = '{
        seq: control_read_data.tag.seq,
        nco: control_read_data.nco,
        index: control_read_data.frame.index,
        blind: control_read_data.blind,
        address: read_addr_q0
    };
    late_q[SYMBOL_READ_STAGE] = '{
        lock: symbol_read_data.frame.lock,
        start: symbol_read_data.start,
        format: symbol_read_data.format,
        known: symbol_read_data.known,
        known_x: symbol_read_data.known_x,
        known_y: symbol_read_data.known_y,
        shape: symbol_read_data.shape,
        ref_mask: symbol_read_data.ref_mask,
        blind: symbol_read_data.blind,
        anchor: symbol_read_data.anchor,
        restart: symbol_read_data.restart,
        unchecked: symbol_read_data.unchecked,
        block: symbol_read_data.block
    };
  end

  // Early side pipeline
  for (genvar stage = 1; stage < SYMBOL_READ_STAGE; stage++) begin : g_early
    always_ff @(posedge clk) begin
      if (side_valid_q[stage-1]) begin
        early_q[stage] <= early_q[stage-1];
      end
    end
  end

  // Late side pipeline
  for (genvar stage = SYMBOL_READ_STAGE + 1; stage <= FRONT_STAGE; stage++) begin : g_late
    always_ff @(posedge clk) begin
      if (side_valid_q[stage-1]) begin
        late_q[stage] <= late_q[stage-1];
      end
    end
  end

  // Symbol word read
  assign symbol_read = side_valid_q[SYMBOL_READ_STAGE-1];
  assign symbol_read_addr = early_q[SYMBOL_READ_STAGE-1].address;

  // Output assignments
  assign out_side_valid = side_valid_q;
  assign out_lane_valid = lane_valid_replica_q;
  assign out_front_valid = front_valid_replica_q;
  assign out_control_lock = control_read_data.frame.lock;
  assign out_control_blind = control_read_data.blind;
  assign out_control_ref_mask = control_read_data.ref_mask;
  assign out_block = symbol_read_data.block;
  assign out_lane_index = early_q[LANE_FIRST_STAGE].index;
  assign out_lane_nco = early_q[LANE_FIRST_STAGE].nco;
  assign out_lane_blind = early_q[LANE_FIRST_STAGE].blind;
  assign out_front = late_q[FRONT_STAGE];

endmodule
