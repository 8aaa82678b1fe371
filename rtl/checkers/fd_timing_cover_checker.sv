// Cover points of the repacker
module fd_timing_cover_checker (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic emit,
    input logic drop
);

  c_skip : cover property (@(posedge clk) disable iff (!rst_n) in_valid && !emit);
  c_insert : cover property (@(posedge clk) disable iff (!rst_n) !in_valid && emit);
  c_drop : cover property (@(posedge clk) disable iff (!rst_n) drop);

endmodule

// Cover point binding
bind fd_tr_repacker fd_timing_cover_checker u_fd_timing_cover_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(in_valid),
    .emit    (emit),
    .drop    (drop)
);
