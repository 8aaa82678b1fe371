// Gradient queues of the equalizer. Short gradients wait DELAY_EQ_SHORT
// blocks and long (DD) gradients DELAY_EQ_LONG blocks in slots addressed by
// the low bits of their block's seq, and every entering block reads the slot
// of its delay with its flags. The reload flags, mirror indices and main taps
// sit beside the short queue flags, and a long gradient whose landing block
// has already entered is dropped.
module fd_eq_queues
  import fd_pkg::*;
  import fd_equalizer_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          in_valid,
    input  logic      [       SEQ_W-1:0]                  in_seq,
    input  logic                                          in_reload,
    input  logic                                          in_guard_valid,
    input  logic      [SHORT_ADDR_W-1:0]                  in_guard_slot,
    input  logic                                          in_guard_trigger,
    input  logic                                          in_centroid_valid,
    input  logic      [SHORT_ADDR_W-1:0]                  in_centroid_slot,
    input  logic      [    MIRROR_W-1:0]                  in_centroid_mirror,
    input  logic      [             1:0][TAP_INDEX_W-1:0] in_centroid_main_tap,
    input  logic                                          in_gradient_valid,
    input  grad_tag_t                                     in_gradient_tag,
    input  grad_set_t                                     in_gradient,
    output logic                                          out_short_flag,
    output logic                                          out_short_rde,
    output logic                                          out_long_flag,
    output logic                                          out_reload,
    output logic      [    MIRROR_W-1:0]                  out_mirror,
    output logic      [             1:0][TAP_INDEX_W-1:0] out_main_tap,
    output grad_set_t                                     out_short_gradient,
    output grad_set_t                                     out_long_gradient,
    output logic      [       SEQ_W-1:0]                  out_newest_seq
);

  localparam int GRAD_SET_W = $bits(grad_set_t);

  // Slot addresses and flags
  logic [SHORT_ADDR_W-1:0] own_slot;
  logic [SHORT_ADDR_W-1:0] short_read_addr;
  logic [LONG_ADDR_W-1:0] long_read_addr;
  logic [SHORT_DEPTH-1:0] short_flag_q;
  logic [SHORT_DEPTH-1:0] short_rde_q;
  logic [LONG_DEPTH-1:0] long_flag_q;
  logic [SHORT_DEPTH-1:0] reload_q;
  logic [SHORT_DEPTH-1:0][MIRROR_W-1:0] mirror_q;
  logic [SHORT_DEPTH-1:0][1:0][TAP_INDEX_W-1:0] main_tap_q;
  logic short_write;
  logic [SHORT_ADDR_W-1:0] short_write_addr;
  logic long_write;
  logic [LONG_ADDR_W-1:0] long_write_addr;

  // Both depths divide the seq range, so the low seq bits address a slot.
  assign own_slot        = in_seq[SHORT_ADDR_W-1:0];
  assign short_read_addr = in_seq[SHORT_ADDR_W-1:0] - SHORT_ADDR_W'(DELAY_EQ_SHORT);
  assign long_read_addr  = in_seq[LONG_ADDR_W-1:0] - LONG_ADDR_W'(DELAY_EQ_LONG);

  // Queue flag registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_flag_q <= '0;
      short_rde_q  <= '0;
      long_flag_q  <= '0;
      reload_q     <= '0;
      mirror_q     <= '0;
      main_tap_q   <= {(2 * SHORT_DEPTH) {TAP_INDEX_W'(CENTER_TAP)}};
    end else begin
      // A block's own slot is the one its update read frees, so a reload
      // command is written over the cleared flag in the same cycle
      if (in_valid) begin
        short_flag_q[short_read_addr] <= 1'b0;
        long_flag_q[long_read_addr]   <= 1'b0;
        reload_q[short_read_addr]     <= 1'b0;
        reload_q[own_slot]            <= in_reload;
      end
      if (in_guard_valid && in_guard_trigger) begin
        reload_q[in_guard_slot] <= 1'b1;
      end
      if (in_centroid_valid) begin
        mirror_q[in_centroid_slot]   <= in_centroid_mirror;
        main_tap_q[in_centroid_slot] <= in_centroid_main_tap;
      end
      if (short_write) begin
        short_flag_q[short_write_addr] <= in_gradient_tag.apply;
        short_rde_q[short_write_addr]  <= in_gradient_tag.rde;
      end
      if (long_write) begin
        long_flag_q[long_write_addr] <= 1'b1;
      end
    end
  end

  // Read slot
  assign out_short_flag = short_flag_q[short_read_addr];
  assign out_short_rde  = short_rde_q[short_read_addr];
  assign out_long_flag  = long_flag_q[long_read_addr];
  assign out_reload     = reload_q[short_read_addr];
  assign out_mirror     = mirror_q[short_read_addr];
  assign out_main_tap   = main_tap_q[short_read_addr];

  // Newest block entered, including one entering now
  logic [SEQ_W-1:0] last_seq_q;
  logic seen_block_q;
  logic [SEQ_W-1:0] newest_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seq_q   <= '0;
      seen_block_q <= 1'b0;
    end else if (in_valid) begin
      last_seq_q   <= in_seq;
      seen_block_q <= 1'b1;
    end
  end

  assign newest_seq       = in_valid ? in_seq : last_seq_q;
  assign out_newest_seq   = newest_seq;

  // Short queue write
  assign short_write      = in_gradient_valid && !in_gradient_tag.dd;
  assign short_write_addr = in_gradient_tag.seq[SHORT_ADDR_W-1:0];

  // A gradient whose update block has already entered is dropped, so that it
  // cannot land on the block one queue depth later.
  logic [SEQ_W-1:0] long_target_distance;
  logic long_late;

  assign long_target_distance = in_gradient_tag.seq + SEQ_W'(DELAY_EQ_LONG) - newest_seq;
  assign long_late = (seen_block_q || in_valid)
      && (long_target_distance == '0 || long_target_distance[SEQ_W-1]);

  // Long queue write
  assign long_write = in_gradient_valid && in_gradient_tag.dd && !long_late;
  assign long_write_addr = in_gradient_tag.seq[LONG_ADDR_W-1:0];

  // Short gradient queue
  fd_ram_1r1w #(
      .WIDTH(GRAD_SET_W),
      .DEPTH(SHORT_DEPTH)
  ) u_short_queue (
      .clk         (clk),
      .write_enable(short_write),
      .write_addr  (short_write_addr),
      .write_data  (in_gradient),
      .read_enable (in_valid),
      .read_addr   (short_read_addr),
      .read_data   (out_short_gradient)
  );

  // Long gradient queue
  fd_ram_1r1w #(
      .WIDTH(GRAD_SET_W),
      .DEPTH(LONG_DEPTH)
  ) u_long_queue (
      .clk         (clk),
      .write_enable(long_write),
      .write_addr  (long_write_addr),
      .write_data  (in_gradient),
      .read_enable (in_valid),
      .read_addr   (long_read_addr),
      .read_data   (out_long_gradient)
  );

endmodule
