// Equalizer invariants, bound into fd_equalizer
module fd_equalizer_checker
  import fd_pkg::*;
  import fd_equalizer_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             tr_eq_valid,
    input block_tag_t                       tr_eq_tag,
    input centre_shift_t                    tr_eq_centre,
    input logic                             eq_foe_valid,
    input symbol_block_t                    eq_foe_block,
    input block_tag_t                       eq_foe_tag,
    input centroid_fb_t                     eq_tr_centroid,
    input error_fb_t                        cpr_eq_error,
    input logic                             short_write,
    input logic          [SHORT_ADDR_W-1:0] short_write_addr,
    input logic          [       SEQ_W-1:0] gradient_seq,
    input logic                             gradient_apply,
    input logic          [ SHORT_DEPTH-1:0] short_flag_q,
    input logic                             long_write,
    input logic          [ LONG_ADDR_W-1:0] long_write_addr,
    input logic          [  LONG_DEPTH-1:0] long_flag_q,
    input logic                             long_gradient_valid,
    input logic                             long_late,
    input logic                             short_eligible,
    input logic                             long_eligible,
    input logic                             short_use_q1,
    input logic                             long_use_q1,
    input logic          [       SEQ_W-1:0] newest_seq,
    input logic                             error_valid_q_last,
    input logic          [       SEQ_W-1:0] window_delay_seq
);

  localparam int OUT_LATENCY = 9;
  localparam int CENTROID_LATENCY = 17;
  localparam int ERROR_LATENCY = 6;

  // Cycles since reset, saturating
  logic [4:0] settled_q;

  // Settling and history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else if (settled_q != '1) begin
      settled_q <= settled_q + 1'b1;
    end
  end

  logic [SEQ_W-1:0] short_target_distance;
  assign short_target_distance = gradient_seq + SEQ_W'(DELAY_EQ_SHORT) - newest_seq;

  // Output latency and tag
  a_output_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_q < 5'(OUT_LATENCY) || eq_foe_valid == $past(
      tr_eq_valid, OUT_LATENCY
  ));

  a_output_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      !eq_foe_valid || settled_q < 5'(OUT_LATENCY) || eq_foe_tag == $past(
      tr_eq_tag, OUT_LATENCY
  ));

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) !eq_foe_valid || !$isunknown(
      {eq_foe_block, eq_foe_tag}
  ));

  // One centroid per block
  a_centroid_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_q < 5'(CENTROID_LATENCY)
      || eq_tr_centroid.valid == $past(
      eq_foe_valid, CENTROID_LATENCY - OUT_LATENCY
  ));

  a_centroid_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      !eq_tr_centroid.valid || settled_q < 5'(CENTROID_LATENCY)
      || eq_tr_centroid.seq == $past(
      eq_foe_tag.seq, CENTROID_LATENCY - OUT_LATENCY
  ));

  a_centroid_range :
  assert property (@(posedge clk) disable iff (!rst_n) !eq_tr_centroid.valid || !$isunknown(
      eq_tr_centroid.offset
  ) && eq_tr_centroid.offset <= 8'sd112 && eq_tr_centroid.offset >= -8'sd112);

  // Window meets own errors
  a_window_delay_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      !error_valid_q_last || settled_q < 5'(OUT_LATENCY + ERROR_LATENCY)
      || window_delay_seq == $past(
      eq_foe_tag.seq, ERROR_LATENCY
  ));

  // Short gradient in time
  a_short_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      !short_write || short_target_distance != '0 && !short_target_distance[SEQ_W-1]);

  // No queued gradient overwritten
  a_short_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      !short_write || !short_flag_q[short_write_addr]);

  a_long_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      !long_write || !long_flag_q[long_write_addr]);

  // Gradient queues. Each slot remembers the block of the gradient written
  // there, and a set flag must be read by exactly that block plus the
  // queue's delay, the slot being the block's seq minus the delay.
  logic [SHORT_DEPTH-1:0][SEQ_W-1:0] short_seq_q;
  logic [LONG_DEPTH-1:0][SEQ_W-1:0] long_seq_q;
  logic [SHORT_DEPTH-1:0] short_pending_q;
  logic [LONG_DEPTH-1:0] long_pending_q;
  logic [SHORT_ADDR_W-1:0] short_read_slot;
  logic [LONG_ADDR_W-1:0] long_read_slot;
  logic [SEQ_W-1:0] long_target_distance;

  assign short_read_slot = SHORT_ADDR_W'(tr_eq_tag.seq - SEQ_W'(DELAY_EQ_SHORT));
  assign long_read_slot = LONG_ADDR_W'(tr_eq_tag.seq - SEQ_W'(DELAY_EQ_LONG));
  assign long_target_distance = gradient_seq + SEQ_W'(DELAY_EQ_LONG) - newest_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_pending_q <= '0;
      long_pending_q <= '0;
      short_seq_q <= '0;
      long_seq_q <= '0;
    end else begin
      if (tr_eq_valid) begin
        short_pending_q[short_read_slot] <= 1'b0;
        long_pending_q[long_read_slot]   <= 1'b0;
      end
      if (short_write) begin
        short_pending_q[short_write_addr] <= gradient_apply;
        short_seq_q[short_write_addr] <= gradient_seq;
      end
      if (long_write) begin
        long_pending_q[long_write_addr] <= 1'b1;
        long_seq_q[long_write_addr] <= gradient_seq;
      end
    end
  end

  a_short_flag :
  assert property (@(posedge clk) disable iff (!rst_n) short_flag_q == short_pending_q);

  a_long_flag :
  assert property (@(posedge clk) disable iff (!rst_n) long_flag_q == long_pending_q);

  a_short_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tr_eq_valid || !short_pending_q[short_read_slot]
      || tr_eq_tag.seq == short_seq_q[short_read_slot] + SEQ_W'(DELAY_EQ_SHORT));

  a_long_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tr_eq_valid || !long_pending_q[long_read_slot]
      || tr_eq_tag.seq == long_seq_q[long_read_slot] + SEQ_W'(DELAY_EQ_LONG));

  // A long gradient is dropped exactly when its block has already entered
  a_long_dropped_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      !long_gradient_valid || long_write == (long_target_distance != '0
      && long_target_distance <= SEQ_W'(DELAY_EQ_LONG)));

  // Long error in time
  a_long_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) !long_gradient_valid || !long_late);

  // One gradient engine: the paths never offer two eligible blocks
  a_engine_one_block :
  assert property (@(posedge clk) disable iff (!rst_n) !(short_eligible && long_eligible));

  // At most one step lands on a block
  a_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) !(short_use_q1 && long_use_q1));

  // A centering step is one symbol, and only a removal brings samples
  a_centre_step :
  assert property (@(posedge clk) disable iff (!rst_n) !tr_eq_valid || !$isunknown(
      tr_eq_centre
  ) && tr_eq_centre.step != -2'sd2 &&
      (tr_eq_centre.step == -2'sd1 || (tr_eq_centre.x == '0 && tr_eq_centre.y == '0)));

  a_error_known :
  assert property (@(posedge clk) disable iff (!rst_n) !cpr_eq_error.valid || !$isunknown(
      {cpr_eq_error.seq, cpr_eq_error.error}
  ));

endmodule

// Checker binding
bind fd_equalizer fd_equalizer_checker u_equalizer_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .tr_eq_valid        (tr_eq_valid),
    .tr_eq_tag          (tr_eq_tag),
    .tr_eq_centre       (tr_eq_centre),
    .eq_foe_valid       (eq_foe_valid),
    .eq_foe_block       (eq_foe_block),
    .eq_foe_tag         (eq_foe_tag),
    .eq_tr_centroid     (eq_tr_centroid),
    .cpr_eq_error       (cpr_eq_error),
    .short_write        (u_queues.short_write),
    .short_write_addr   (u_queues.short_write_addr),
    .gradient_seq       (gradient_tag.seq),
    .gradient_apply     (gradient_tag.apply),
    .short_flag_q       (u_queues.short_flag_q),
    .long_write         (u_queues.long_write),
    .long_write_addr    (u_queues.long_write_addr),
    .long_flag_q        (u_queues.long_flag_q),
    .long_gradient_valid(gradient_valid && gradient_tag.dd),
    .long_late          (u_queues.long_late),
    .short_eligible     (short_eligible),
    .long_eligible      (long_eligible),
    .short_use_q1       (short_use_q1 && valid_q1),
    .long_use_q1        (long_use_q1 && valid_q1),
    .newest_seq         (newest_seq),
    .error_valid_q_last (error_valid_q[ERROR_LATENCY-1]),
    .window_delay_seq   (window_delay_read.tag.seq)
);
