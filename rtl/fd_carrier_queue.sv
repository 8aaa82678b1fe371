// Phase queue of carrier recovery, a shift register with its head at entry 0.
// Each cycle the pop count shifts the entries down and the push list lands
// right behind the last entry that stays.
module fd_carrier_queue
  import fd_pkg::*;
  import fd_carrier_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             push_valid,
    input  logic         [  REF_COUNT_W-1:0] push_count,
    input  phase_entry_t [           REFS:0] push_entry,
    input  logic                             pop_valid,
    input  logic         [  REF_COUNT_W-1:0] pop_count,
    output logic         [QUEUE_COUNT_W-1:0] count,
    output phase_entry_t [           REFS:0] head
);

  localparam int OFFSET_W = QUEUE_COUNT_W + 1;

  // Queue entries and count
  phase_entry_t [QUEUE_DEPTH-1:0] entry_q;
  logic [QUEUE_COUNT_W-1:0] count_q;
  logic [REF_COUNT_W-1:0] popped;
  logic [REF_COUNT_W-1:0] pushed;
  logic [QUEUE_COUNT_W-1:0] kept;

  assign popped = pop_valid ? pop_count : '0;
  assign pushed = push_valid ? push_count : '0;
  assign kept   = count_q - QUEUE_COUNT_W'(popped);

  // Count register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (pop_valid || push_valid) begin
      count_q <= kept + QUEUE_COUNT_W'(pushed);
    end
  end

  // Shift down, then fill
  for (genvar position = 0; position < QUEUE_DEPTH; position++) begin : g_entry
    logic [OFFSET_W-1:0] push_offset;
    logic load;
    phase_entry_t next;

    // Push placement
    assign push_offset = OFFSET_W'(position) - OFFSET_W'(kept);

    always_comb begin
      load = 1'b0;
      next = entry_q[position];
      if (OFFSET_W'(position) < OFFSET_W'(kept)) begin
        for (int shift = 0; shift <= REFS; shift++) begin
          if ((popped == REF_COUNT_W'(shift)) && (position + shift < QUEUE_DEPTH)) begin
            next = entry_q[position+shift];
          end
        end
        load = (popped != '0);
      end else begin
        for (int slot = 0; slot <= REFS; slot++) begin
          if ((push_offset == OFFSET_W'(slot)) && (REF_COUNT_W'(slot) < pushed)) begin
            next = push_entry[slot];
            load = 1'b1;
          end
        end
      end
    end

    // Entry registers
    always_ff @(posedge clk) begin
      if (load) begin
        entry_q[position] <= next;
      end
    end
  end

  // Output assignments
  assign count = count_q;
  assign head  = entry_q[REFS:0];

endmodule
