// Early-result buffer for the pilot frequency error. Each result is written
// under its target sequence number and read by the block with that sequence,
// which clears the pending flag.
module fd_freq_feedback
  import fd_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  freq_fb_t                cpr_foe_freq,
    input  logic                    block_valid,
    input  logic        [SEQ_W-1:0] block_seq,
    output logic signed [     23:0] buffer_freq_error
);

  // Local sizes
  localparam int ERROR_W = 24;
  localparam int DEPTH = 2 ** $clog2(DELAY_FREQ + 1);
  localparam int ADDR_W = $clog2(DEPTH);

  // Buffer entry
  typedef struct packed {
    logic [SEQ_W-1:0] target;
    logic signed [ERROR_W-1:0] error;
  } entry_t;

  // Buffer addressing
  logic [SEQ_W-1:0] write_target;
  logic [ADDR_W-1:0] write_addr;
  logic [ADDR_W-1:0] read_addr;
  entry_t write_entry;
  entry_t read_entry;
  logic [DEPTH-1:0] pending_q;
  logic bypass;

  // Stage 1 registers
  logic pending_q1;
  logic bypass_q1;
  logic signed [ERROR_W-1:0] bypass_error_q1;
  logic [SEQ_W-1:0] seq_q1;

  // Write and read addresses
  assign write_target = cpr_foe_freq.seq + SEQ_W'(DELAY_FREQ);
  assign write_addr = write_target[ADDR_W-1:0];
  assign read_addr = block_seq[ADDR_W-1:0];
  assign write_entry.target = write_target;
  assign write_entry.error = cpr_foe_freq.error;

  // A result that arrives with its own block bypasses the RAM.
  assign bypass = block_valid & cpr_foe_freq.valid & (write_target == block_seq);

  // Early result RAM
  fd_ram_1r1w #(
      .WIDTH($bits(entry_t)),
      .DEPTH(DEPTH)
  ) u_buffer (
      .clk         (clk),
      .write_enable(cpr_foe_freq.valid),
      .write_addr  (write_addr),
      .write_data  (write_entry),
      .read_enable (block_valid),
      .read_addr   (read_addr),
      .read_data   (read_entry)
  );

  // Pending flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (cpr_foe_freq.valid && !bypass && (write_addr == ADDR_W'(entry))) begin
          pending_q[entry] <= 1'b1;
        end else if (block_valid && (read_addr == ADDR_W'(entry))) begin
          pending_q[entry] <= 1'b0;
        end
      end
    end
  end

  // Read side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q1 <= 1'b0;
      bypass_q1  <= 1'b0;
    end else if (block_valid) begin
      pending_q1 <= pending_q[read_addr];
      bypass_q1  <= bypass;
    end
  end

  // Bypass register
  always_ff @(posedge clk) begin
    if (block_valid) begin
      bypass_error_q1 <= cpr_foe_freq.error;
      seq_q1 <= block_seq;
    end
  end

  // Applied error
  always_comb begin
    if (bypass_q1) begin
      buffer_freq_error = bypass_error_q1;
    end else if (pending_q1 && (read_entry.target == seq_q1)) begin
      buffer_freq_error = read_entry.error;
    end else begin
      buffer_freq_error = '0;
    end
  end

endmodule
