// Cover points of the capture buffer
module fd_perfmon_cover_checker
  import fd_pkg::*;
  import fd_perfmon_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input capture_state_e   state_q,
    input capture_trigger_e trigger_q,
    input logic             write_block
);

  logic starts;

  assign starts = state_q == CAPTURE_ARMED && write_block;

  c_trigger_immediate : cover property (@(posedge clk) disable iff (!rst_n) starts && trigger_q == TRIGGER_IMMEDIATE);
  c_trigger_frame_start : cover property (@(posedge clk) disable iff (!rst_n) starts && trigger_q == TRIGGER_FRAME_START);
  c_trigger_slip :
  cover property (@(posedge clk) disable iff (!rst_n) starts && trigger_q != TRIGGER_IMMEDIATE
                  && trigger_q != TRIGGER_FRAME_START);

endmodule

// Cover point binding
bind fd_perfmon_capture fd_perfmon_cover_checker u_fd_perfmon_cover_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .state_q    (state_q),
    .trigger_q  (trigger_q),
    .write_block(write_block)
);
