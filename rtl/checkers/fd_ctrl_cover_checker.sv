// Cover points of control: interrupts and the kinds of commit
module fd_ctrl_cover_checker
  import fd_pkg::*;
  import fd_ctrl_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input irq_vec_t event_irq_set,
    input logic     commit_cfg_copy,
    input logic     commit_cfg_reload,
    input logic     commit_cfg_scan,
    input logic     search_load,
    input logic     soft_reset,
    input logic     commit_busy,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields whose change names a commit kind are read.
    input cfg_set_t cfg_active
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Fields compared before and after each copy
  typedef struct packed {
    logic signed [31:0] beta;
    format_e format;
    logic [SPACING_W-1:0] spacing;
    logic [1:0] ml_stages;
    logic [3:0] window_n;
    logic triangular;
    logic blind;
    eq_mode_e mode;
  } compared_t;

  logic copy_q;
  compared_t before_q;
  compared_t active;

  assign active = '{
          beta: cfg_active.cdc.beta,
          format: cfg_active.frame.format,
          spacing: cfg_active.frame.spacing,
          ml_stages: cfg_active.frame.ml_stages,
          window_n: cfg_active.frame.window_n,
          triangular: cfg_active.frame.triangular,
          blind: cfg_active.frame.blind,
          mode: cfg_active.eq.mode
      };

  // Configuration before each copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q <= 1'b0;
      before_q <= '0;
    end else begin
      copy_q <= commit_cfg_copy;
      if (commit_cfg_copy) begin
        before_q <= active;
      end
    end
  end

  // Every interrupt source
  for (genvar bit_index = 0; bit_index < IRQ_W; bit_index++) begin : g_irq
    c_event : cover property (@(posedge clk) event_irq_set[bit_index]);
  end

  // Kinds of commit, by the field that changed
  c_commit_dispersion :
  cover property (@(posedge clk) copy_q && active.beta != before_q.beta);
  c_commit_format :
  cover property (@(posedge clk) copy_q && active.format != before_q.format);
  c_commit_qpsk_to_64qam :
  cover property (@(posedge clk) copy_q && before_q.format == FMT_QPSK
                  && active.format == FMT_64QAM);
  c_commit_spacing :
  cover property (@(posedge clk) copy_q && active.spacing != before_q.spacing);
  c_commit_ml_stages :
  cover property (@(posedge clk) copy_q && active.ml_stages != before_q.ml_stages);
  c_commit_window :
  cover property (@(posedge clk) copy_q && (active.window_n != before_q.window_n
                  || active.triangular != before_q.triangular));
  c_commit_blind :
  cover property (@(posedge clk) copy_q && active.blind != before_q.blind);
  c_commit_equalizer_mode :
  cover property (@(posedge clk) copy_q && active.mode != before_q.mode);
  c_commit_reload : cover property (@(posedge clk) commit_cfg_reload);
  c_commit_scan : cover property (@(posedge clk) commit_cfg_scan);
  c_search_load : cover property (@(posedge clk) search_load);
  c_soft_reset_in_commit : cover property (@(posedge clk) soft_reset && commit_busy);

endmodule

// Cover point binding
bind fd_ctrl fd_ctrl_cover_checker u_fd_ctrl_cover_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .event_irq_set    (event_irq_set),
    .commit_cfg_copy  (commit_cfg_copy),
    .commit_cfg_reload(commit_cfg_reload),
    .commit_cfg_scan  (commit_cfg_scan),
    .search_load      (foe_status_q.search_done),
    .soft_reset       (regs_commit_soft_reset_d),
    .commit_busy      (commit_regs_busy),
    .cfg_active       (cfg_active)
);
