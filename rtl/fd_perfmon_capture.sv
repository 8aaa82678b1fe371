// Capture buffer. A START arms the capture, and from the trigger block on the
// first CAPTURE_LANES lanes of every valid block are written into one word of
// the single-port RAM until 4,096 entries per polarization are stored. APB
// reads go to the RAM only while no capture is armed or running, so the one
// port never sees a read and a write together. A read takes three cycles:
// RAM access, lane select and the registered word back to control.
module fd_perfmon_capture
  import fd_pkg::*;
  import fd_perfmon_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    // Blocks at the monitor's input registers
    input  logic                                   in_valid,
    input  symbol_block_t                          in_block,
    input  logic                                   in_commit,
    input  logic             [        INDEX_W-1:0] in_index,
    input  logic                                   in_lock,
    input  logic                                   in_slip,
    // Register requests
    input  logic                                   regs_start,
    input  logic                                   regs_abort,
    input  capture_trigger_e                       regs_trigger,
    input  logic                                   regs_read,
    input  logic             [CAPTURE_INDEX_W-1:0] regs_index,
    input  logic                                   ctrl_soft_reset,
    input  logic                                   ctrl_los,
    output capture_status_t                        capture_status,
    output logic                                   capture_read_valid,
    output pm_word_t                               capture_read_word
);

  localparam int FRAME_END = FRAME_LEN;

  typedef logic [CAPTURE_ADDR_W-1:0] capture_addr_t;
  typedef logic [CAPTURE_WIDTH-1:0] capture_word_t;

  // State
  capture_state_e state_q;
  capture_state_e state_d;
  capture_trigger_e trigger_q;
  capture_addr_t write_addr_q;
  logic [CAPTURE_ADDR_W:0] written_q;
  logic done_q;
  logic aborted_q;
  logic marked_q;
  logic [INDEX_W-1:0] first_index_q;
  logic first_lock_q;
  logic abort;
  logic busy;
  logic start;
  logic write_block;
  logic last_block;

  // Trigger of the block at the input registers
  logic frame_start;
  logic triggered;
  logic [INDEX_W:0] to_frame_end;

  always_comb begin
    to_frame_end = (INDEX_W + 1)'(FRAME_END) - (INDEX_W + 1)'(in_index);
    frame_start  = in_lock && ((in_index == '0) || (to_frame_end < (INDEX_W + 1)'(LANES)));
    unique case (trigger_q)
      TRIGGER_IMMEDIATE: triggered = 1'b1;
      TRIGGER_FRAME_START: triggered = frame_start;
      default: triggered = in_slip;
    endcase
  end

  assign busy = state_q != CAPTURE_IDLE;
  assign abort = regs_abort || ctrl_soft_reset || ctrl_los;
  assign start = regs_start && !abort && !busy;
  assign write_block = in_valid && !abort &&
      ((state_q == CAPTURE_RUNNING) || (state_q == CAPTURE_ARMED && triggered));
  assign last_block = write_addr_q == capture_addr_t'(CAPTURE_DEPTH - 1);

  always_comb begin
    state_d = state_q;
    if (busy && abort) begin
      state_d = CAPTURE_IDLE;
    end else if (start) begin
      state_d = CAPTURE_ARMED;
    end else if (write_block) begin
      state_d = last_block ? CAPTURE_IDLE : CAPTURE_RUNNING;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CAPTURE_IDLE;
      trigger_q <= TRIGGER_IMMEDIATE;
      write_addr_q <= '0;
      written_q <= '0;
      done_q <= 1'b0;
      aborted_q <= 1'b0;
      marked_q <= 1'b0;
      first_index_q <= '0;
      first_lock_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (start) begin
        trigger_q <= regs_trigger;
        write_addr_q <= '0;
        written_q <= '0;
        done_q <= 1'b0;
        aborted_q <= 1'b0;
        marked_q <= 1'b0;
        first_index_q <= '0;
        first_lock_q <= 1'b0;
      end else if (busy && abort) begin
        aborted_q <= 1'b1;
      end else if (write_block) begin
        write_addr_q <= write_addr_q + capture_addr_t'(1);
        written_q <= written_q + (CAPTURE_ADDR_W + 1)'(1);
        done_q <= last_block;
        if (in_commit) begin
          marked_q <= 1'b1;
        end
        if (state_q == CAPTURE_ARMED) begin
          first_index_q <= in_index;
          first_lock_q  <= in_lock;
        end
      end
    end
  end

  // APB reads of the RAM, only while idle
  logic read_q1;
  logic read_q2;
  logic in_range_q2;
  logic [CAPTURE_LANE_W-1:0] lane_q2;
  logic polarization_q2;
  logic read_q3;
  pm_word_t read_word_q3;
  logic [CAPTURE_ENTRY_W-1:0] entry;
  logic in_range;

  assign entry = regs_index[CAPTURE_INDEX_W-1:1];
  assign in_range = {1'b0, entry} < CAPTURE_COUNT_W'({written_q, CAPTURE_LANE_W'(0)});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q1 <= 1'b0;
      read_q2 <= 1'b0;
      read_q3 <= 1'b0;
    end else begin
      read_q1 <= regs_read && !busy;
      read_q2 <= read_q1;
      read_q3 <= read_q2;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q1) begin
      in_range_q2 <= in_range;
      lane_q2 <= entry[CAPTURE_LANE_W-1:0];
      polarization_q2 <= regs_index[0];
    end
  end

  // RAM
  logic ram_enable;
  capture_addr_t ram_addr;
  capture_word_t ram_write_data;
  capture_word_t ram_read_data;

  always_comb begin
    for (int lane = 0; lane < CAPTURE_LANES; lane++) begin
      ram_write_data[lane*CAPTURE_SYMBOL_W+:CAPTURE_SYMBOL_W] = {
        in_block.x[lane], in_block.y[lane]
      };
    end
  end

  assign ram_enable = write_block || (read_q1 && in_range);
  assign ram_addr   = write_block ? write_addr_q : entry[CAPTURE_ENTRY_W-1:CAPTURE_LANE_W];

  fd_ram_1rw #(
      .WIDTH(CAPTURE_WIDTH),
      .DEPTH(CAPTURE_DEPTH)
  ) u_ram (
      .clk         (clk),
      .enable      (ram_enable),
      .write_enable(write_block),
      .addr        (ram_addr),
      .write_data  (ram_write_data),
      .read_data   (ram_read_data)
  );

  // Entry select
  logic [CAPTURE_SYMBOL_W-1:0] symbol_word;
  cplx_t symbol;

  always_comb begin
    symbol_word = ram_read_data[lane_q2*CAPTURE_SYMBOL_W+:CAPTURE_SYMBOL_W];
    symbol = polarization_q2 ? symbol_word[2*DATA_W-1:0] : symbol_word[4*DATA_W-1:2*DATA_W];
  end

  always_ff @(posedge clk) begin
    if (read_q2) begin
      if (in_range_q2) begin
        read_word_q3 <= {16'(symbol.im), 16'(symbol.re)};
      end else begin
        read_word_q3 <= '0;
      end
    end
  end

  assign capture_read_valid = read_q3;
  assign capture_read_word  = read_word_q3;

  // Status
  always_comb begin
    capture_status.busy = busy;
    capture_status.running = state_q == CAPTURE_RUNNING;
    capture_status.done = done_q;
    capture_status.aborted = aborted_q;
    capture_status.marked = marked_q;
    capture_status.count = CAPTURE_COUNT_W'({written_q, CAPTURE_LANE_W'(0)});
    capture_status.first_index = first_index_q;
    capture_status.first_lock = first_lock_q;
  end

endmodule
