// Slip records of one polarization. The corrections of every written block are
// compacted into a short window of records, which age by one per written block
// and leave once no block still to be read can reach them, so a wrapped
// position never meets an old record. Each record gives the quarter turns of
// every lane of the block being read, and a lane takes those of all records.
module fd_carrier_back_records
  import fd_pkg::*;
  import fd_carrier_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // Written block
    input  logic                               in_valid,
    input  logic         [     LANES-1:0]      in_correction,
    input  back_record_t [     LANES-1:0]      in_record,
    // Block read, COMPACT_LAT cycles after its read
    input  logic                               in_read,
    input  logic         [POSITION_W-1:0]      in_read_position,
    input  logic                               in_check,
    output logic         [     LANES-1:0][1:0] out_turns
);

  localparam int RECORDS = SLIP_RECORDS;
  localparam int COUNT_W = $clog2(LANES + 1);

  // Record compaction
  logic compact_valid;
  logic [COUNT_W-1:0] compact_count;
  logic [REFS-1:0] compact_keep;
  logic [REFS-1:0][$bits(back_record_t)-1:0] compact_data;

  fd_compact #(
      .ITEMS    (LANES),
      .OUT_ITEMS(REFS),
      .WIDTH    ($bits(back_record_t))
  ) u_compact (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_keep  (in_correction),
      .in_data  (in_record),
      .out_valid(compact_valid),
      .out_count(compact_count),
      .out_keep (compact_keep),
      .out_data (compact_data)
  );

  // Record window, newest at the top
  back_slot_t [RECORDS-1:0] window_q;
  back_slot_t [RECORDS-1:0] aged;
  back_slot_t [REFS-1:0] arriving;

  always_comb begin
    for (int slot = 0; slot < RECORDS; slot++) begin
      aged[slot] = window_q[slot];
      if (window_q[slot].age == SLIP_AGE_W'(CPR_BACK_BLOCKS + 1)) begin
        aged[slot].valid = 1'b0;
      end else begin
        aged[slot].age = window_q[slot].age + SLIP_AGE_W'(1);
      end
    end
    for (int slot = 0; slot < REFS; slot++) begin
      arriving[slot] = '{
          valid: compact_keep[slot],
          age: '0,
          record: back_record_t'(compact_data[slot])
      };
    end
  end

  // Record window update. Slot s takes slot s + count of the aged window
  // followed by the arriving records.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
    end else if (compact_valid) begin
      for (int slot = 0; slot < RECORDS; slot++) begin
        for (int count = 0; count <= REFS; count++) begin
          if (compact_count == COUNT_W'(count)) begin
            if (slot + count < RECORDS) begin
              window_q[slot] <= aged[(slot+count<RECORDS)?slot+count : 0];
            end else begin
              window_q[slot] <= arriving[(slot+count<RECORDS)?0 : slot+count-RECORDS];
            end
          end
        end
      end
    end
  end

  // Record checks
  logic [RECORDS-1:0][LANES-1:0][1:0] record_turns;

  for (genvar slot = 0; slot < RECORDS; slot++) begin : g_record
    fd_carrier_back_record u_record (
        .clk              (clk),
        .in_enable        (in_read),
        .in_valid         (window_q[slot].valid),
        .in_record        (window_q[slot].record),
        .in_block_position(in_read_position),
        .out_turns        (record_turns[slot])
    );
  end

  // Lane turns
  always_ff @(posedge clk) begin
    if (in_check) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [1:0] turns;
        turns = '0;
        for (int slot = 0; slot < RECORDS; slot++) begin
          turns = turns | record_turns[slot][lane];
        end
        out_turns[lane] <= turns;
      end
    end
  end

endmodule
