// Cover points of the frequency offset estimator
module fd_freq_cover_checker
  import fd_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     out_valid,
    input logic [NCO_W-1:0] out_freq
);

  c_word_high_rail :
  cover property (@(posedge clk) disable iff (!rst_n)
                  out_valid && out_freq == {1'b0, {(NCO_W - 1) {1'b1}}});
  c_word_low_rail :
  cover property (@(posedge clk) disable iff (!rst_n)
                  out_valid && out_freq == {1'b1, {(NCO_W - 1) {1'b0}}});

endmodule

// Cover point binding
bind fd_freq fd_freq_cover_checker u_fd_freq_cover_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .out_valid(foe_fs_valid),
    .out_freq (foe_fs_nco.freq)
);
