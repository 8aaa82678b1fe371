// Cover points of the acquisition sequencer
module fd_ctrl_acq_cover_checker
  import fd_pkg::*;
  import fd_ctrl_pkg::*;
  import fd_ctrl_acq_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input acq_step_e step_q,
    input logic      hold_q,
    input logic      los_acq_set,
    input logic      acq_irq_timeout,
    input logic      acq_irq_done,
    input logic [ACQ_LIMIT_W-1:0] count_q,
    input logic [ACQ_LIMIT_W-1:0] time_count_q
);

  // Every step
  c_step_detect : cover property (@(posedge clk) disable iff (!rst_n) step_q == ACQ_DETECT && !hold_q);
  c_step_scan : cover property (@(posedge clk) disable iff (!rst_n) step_q == ACQ_SCAN);
  c_step_timing : cover property (@(posedge clk) disable iff (!rst_n) step_q == ACQ_TIMING);
  c_step_cma : cover property (@(posedge clk) disable iff (!rst_n) step_q == ACQ_CMA);
  c_step_search : cover property (@(posedge clk) disable iff (!rst_n) step_q == ACQ_SEARCH);
  c_step_frame : cover property (@(posedge clk) disable iff (!rst_n) step_q == ACQ_FRAME);
  c_step_pilot : cover property (@(posedge clk) disable iff (!rst_n) step_q == ACQ_PILOT);
  c_step_rde : cover property (@(posedge clk) disable iff (!rst_n) step_q == ACQ_RDE);
  c_step_dd : cover property (@(posedge clk) disable iff (!rst_n) step_q == ACQ_DD);
  c_done : cover property (@(posedge clk) disable iff (!rst_n) acq_irq_done);

  // Restarts
  c_timeout : cover property (@(posedge clk) disable iff (!rst_n) acq_irq_timeout);
  c_restart_on_loss :
  cover property (@(posedge clk) disable iff (!rst_n) los_acq_set && !hold_q && step_q != ACQ_OFF
                  && step_q != ACQ_DETECT);

  // A block counted while the step waits for a commit of its own
  c_block_not_timed :
  cover property (@(posedge clk) disable iff (!rst_n) count_q == $past(count_q) + 1'b1
                  && time_count_q == $past(time_count_q));

endmodule

// Cover point binding
bind fd_ctrl_acq fd_ctrl_acq_cover_checker u_fd_ctrl_acq_cover_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .step_q         (step_q),
    .hold_q         (hold_q),
    .los_acq_set    (los_acq_set),
    .acq_irq_timeout(acq_irq_timeout),
    .acq_irq_done   (acq_irq_done),
    .count_q        (count_q),
    .time_count_q   (time_count_q)
);
