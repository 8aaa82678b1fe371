// Formal harness for the equalizer's gradient queues. The harness follows
// one slot of each queue, picked by the solver, and checks that a gradient
// lands on exactly the block DELAY_EQ_SHORT or DELAY_EQ_LONG after its own,
// or is dropped, and never waits for a later block. The lanes, taps, guard
// and centroid are cut points, so their outputs are free.
module fd_eq_queue_formal
  import fd_pkg::*;
  import fd_equalizer_pkg::*;
#(
    // Queues whose properties are asserted, one proof each
    parameter bit SHORT_QUEUE = 1'b1,
    parameter bit LONG_QUEUE  = 1'b1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             tr_eq_valid,
    input sample_block_t                    tr_eq_block,
    input logic                             tr_eq_commit,
    input logic                             tr_eq_drop,
    input centre_shift_t                    tr_eq_centre,
    input error_fb_t                        cpr_eq_error,
    input eq_cfg_t                          ctrl_eq_cfg,
    input logic          [SHORT_ADDR_W-1:0] short_slot,
    input logic          [ LONG_ADDR_W-1:0] long_slot
);

  typedef logic [SEQ_W-1:0] seq_t;

  block_tag_t tr_eq_tag;
  logic eq_foe_valid;
  symbol_block_t eq_foe_block;
  block_tag_t eq_foe_tag;
  centroid_fb_t eq_tr_centroid;
  eq_status_t eq_ctrl_status;

  fd_equalizer dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .tr_eq_valid   (tr_eq_valid),
      .tr_eq_block   (tr_eq_block),
      .tr_eq_tag     (tr_eq_tag),
      .tr_eq_centre  (tr_eq_centre),
      .cpr_eq_error  (cpr_eq_error),
      .ctrl_eq_cfg   (ctrl_eq_cfg),
      .eq_foe_valid  (eq_foe_valid),
      .eq_foe_block  (eq_foe_block),
      .eq_foe_tag    (eq_foe_tag),
      .eq_tr_centroid(eq_tr_centroid),
      .eq_ctrl_status(eq_ctrl_status)
  );

  // Reset in the first cycle, then a reset (or soft reset) at any time
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;

  // Blocks numbered from 0 after reset, one more on every valid block, as
  // timing recovery numbers them
  seq_t next_seq_q;
  logic seen_q;
  seq_t newest_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q <= '0;
      seen_q <= 1'b0;
    end else if (tr_eq_valid) begin
      next_seq_q <= next_seq_q + 1'b1;
      seen_q <= 1'b1;
    end
  end

  assign tr_eq_tag  = '{seq: next_seq_q, commit: tr_eq_commit, drop: tr_eq_drop};
  assign newest_seq = tr_eq_valid ? next_seq_q : next_seq_q - 1'b1;

  // Carrier recovery returns the error of a block that has entered the
  // unit, within LONG_DEPTH blocks of it
  logic tracked_stable;
  logic [SHORT_ADDR_W-1:0] short_slot_q;
  logic [LONG_ADDR_W-1:0] long_slot_q;

  always_ff @(posedge clk) begin
    short_slot_q <= short_slot;
    long_slot_q  <= long_slot;
  end

  assign tracked_stable = first_q || (short_slot == short_slot_q && long_slot == long_slot_q);

  always_comb begin
    if (first_q) assume (!rst_n);
    assume (tracked_stable);
    if (cpr_eq_error.valid) begin
      assume (seen_q || tr_eq_valid);
      assume (seq_t'(newest_seq - cpr_eq_error.seq) < seq_t'(LONG_DEPTH));
    end
  end

  // The tracked slot of each queue: the gradient written there and not yet
  // read by the block that enters with that slot
  logic short_pending_q;
  seq_t short_seq_q;
  logic long_pending_q;
  seq_t long_seq_q;
  logic short_read;
  logic long_read;
  seq_t short_target;
  seq_t long_target;

  assign short_read = tr_eq_valid && dut.u_queues.short_read_addr == short_slot;
  assign long_read = tr_eq_valid && dut.u_queues.long_read_addr == long_slot;
  assign short_target = short_seq_q + seq_t'(DELAY_EQ_SHORT);
  assign long_target = long_seq_q + seq_t'(DELAY_EQ_LONG);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_pending_q <= 1'b0;
      short_seq_q <= '0;
      long_pending_q <= 1'b0;
      long_seq_q <= '0;
    end else begin
      if (short_read) short_pending_q <= 1'b0;
      if (long_read) long_pending_q <= 1'b0;
      if (dut.u_queues.short_write && dut.u_queues.short_write_addr == short_slot) begin
        short_pending_q <= dut.gradient_tag.apply;
        short_seq_q <= dut.gradient_tag.seq;
      end
      if (dut.u_queues.long_write && dut.u_queues.long_write_addr == long_slot) begin
        long_pending_q <= 1'b1;
        long_seq_q <= dut.gradient_tag.seq;
      end
    end
  end

  // Blocks still to enter before a gradient's target, 1 when it is next
  seq_t short_ahead;
  seq_t long_ahead;
  seq_t write_ahead_short;
  seq_t write_ahead_long;

  assign short_ahead = short_target - (seen_q ? next_seq_q - 1'b1 : seq_t'(-1));
  assign long_ahead = long_target - (seen_q ? next_seq_q - 1'b1 : seq_t'(-1));
  assign write_ahead_short = dut.gradient_tag.seq + seq_t'(DELAY_EQ_SHORT) - newest_seq;
  assign write_ahead_long = dut.gradient_tag.seq + seq_t'(DELAY_EQ_LONG) - newest_seq;

  always_ff @(posedge clk) begin
    if (!first_q && rst_n) begin
      // The unit's own newest block is the harness's
      a_seq_start : assert (seen_q || next_seq_q == '0);
      a_seq_newest :
      assert (seen_q == dut.u_queues.seen_block_q
          && (!seen_q || dut.u_queues.last_seq_q == next_seq_q - 1'b1));
      // The tracked gradient sits in the slot of its own block, its flag is
      // set exactly while it waits, its landing block has not entered, and
      // the block that reads it is the landing block
      if (SHORT_QUEUE) begin
        a_short_slot : assert (!short_pending_q || short_seq_q[SHORT_ADDR_W-1:0] == short_slot);
        a_short_flag : assert (dut.u_queues.short_flag_q[short_slot] == short_pending_q);
        a_short_ahead :
        assert (!short_pending_q || (short_ahead != '0 && short_ahead <= seq_t'(DELAY_EQ_SHORT)));
        a_short_lands : assert (!(short_read && short_pending_q) || tr_eq_tag.seq == short_target);
        // Written before its landing block enters
        a_short_in_time :
        assert (!dut.u_queues.short_write || (write_ahead_short != '0
            && write_ahead_short <= seq_t'(DELAY_EQ_SHORT)));
      end
      if (LONG_QUEUE) begin
        a_long_slot : assert (!long_pending_q || long_seq_q[LONG_ADDR_W-1:0] == long_slot);
        a_long_flag : assert (dut.u_queues.long_flag_q[long_slot] == long_pending_q);
        a_long_ahead :
        assert (!long_pending_q || (long_ahead != '0 && long_ahead <= seq_t'(DELAY_EQ_LONG)));
        a_long_lands : assert (!(long_read && long_pending_q) || tr_eq_tag.seq == long_target);
        // Dropped exactly when its landing block has already entered
        a_long_dropped_late :
        assert (!(dut.gradient_valid && dut.gradient_tag.dd) || dut.u_queues.long_write
            == (write_ahead_long != '0 && write_ahead_long <= seq_t'(DELAY_EQ_LONG)));
      end
    end
  end

endmodule
