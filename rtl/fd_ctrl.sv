// Slice control. The APB4 slave reaches the register file, whose configuration
// shadows the commit sequencer copies into the active set, and the active set
// then follows a marker down the datapath. Unit status is registered once on
// entry and feeds the readbacks, the interrupt status and loss-of-signal
// detection. The acquisition sequencer writes the shadows and requests commits
// as software does, and the soft reset bit holds the datapath in reset while
// control keeps running.
module fd_ctrl
  import fd_pkg::*;
  import fd_ctrl_pkg::*;
  import fd_ctrl_acq_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               apb_psel,
    input  logic               apb_penable,
    input  logic               apb_pwrite,
    input  logic        [11:0] apb_paddr,
    input  logic        [31:0] apb_pwdata,
    input  logic        [ 3:0] apb_pstrb,
    /* verilator lint_off UNUSED */
    // Protection unused
    input  logic        [ 2:0] apb_pprot,
    /* verilator lint_on UNUSED */
    output logic               apb_pready,
    output logic        [31:0] apb_prdata,
    output logic               apb_pslverr,
    output logic               irq,
    output logic               ctrl_soft_reset,
    output fe_cfg_t            ctrl_fe_cfg,
    output cdc_cfg_t           ctrl_cdc_cfg,
    output tr_cfg_t            ctrl_tr_cfg,
    output eq_cfg_t            ctrl_eq_cfg,
    output foe_cfg_t           ctrl_foe_cfg,
    output fs_cfg_t            ctrl_fs_cfg,
    output frame_cfg_t         ctrl_frame_cfg,
    output logic               ctrl_foe_copied,
    output logic               ctrl_fe_commit,
    output logic               ctrl_cdc_prepare,
    output logic               ctrl_pm_los,
    output logic               ctrl_pm_write,
    output logic        [11:0] ctrl_pm_addr,
    output logic        [31:0] ctrl_pm_wdata,
    output logic        [ 3:0] ctrl_pm_wstrb,
    output logic               ctrl_pm_read,
    input  logic        [31:0] pm_ctrl_read_word,
    input  logic               pm_ctrl_read_hit,
    input  logic               pm_ctrl_read_only,
    input  logic               pm_ctrl_read_wait,
    input  logic               pm_ctrl_read_refused,
    input  logic               pm_ctrl_data_valid,
    input  logic        [31:0] pm_ctrl_data,
    input  fe_status_t         fe_ctrl_status,
    input  logic               fe_ctrl_marked,
    input  cdc_status_t        cdc_ctrl_status,
    input  tr_status_t         tr_ctrl_status,
    input  eq_status_t         eq_ctrl_status,
    input  foe_status_t        foe_ctrl_status,
    input  logic               foe_ctrl_search_busy,
    input  fs_status_t         fs_ctrl_status,
    input  cpr_status_t        cpr_ctrl_status,
    /* verilator lint_off UNUSED */
    // Control has no use for the demapper's frame output flag
    input  dm_status_t         dm_ctrl_status
    /* verilator lint_on UNUSED */
);

  // Unit status on entry
  fe_status_t fe_status_q;
  logic fe_marked_q;
  cdc_status_t cdc_status_q;
  tr_status_t tr_status_q;
  eq_status_t eq_status_q;
  foe_status_t foe_status_q;
  fs_status_t fs_status_q;
  cpr_status_t cpr_status_q;
  logic dm_commit_done_q;
  logic foe_search_busy_q;
  logic [POWER_W-1:0] fe_power_q;
  logic header_found_q;

  // APB and registers
  logic apb_regs_write;
  reg_addr_t apb_regs_addr;
  reg_word_t apb_regs_wdata;
  reg_strb_t apb_regs_wstrb;
  reg_word_t regs_apb_read_data;
  logic regs_apb_read_error;
  logic regs_apb_write_error;
  reg_word_t cfg_regs_read_word;
  logic cfg_regs_read_hit;
  cfg_set_t cfg_active;
  logic regs_commit_go;
  logic regs_commit_soft_reset_d;
  irq_vec_t regs_irq_enable;
  irq_vec_t regs_irq_clear;
  logic [LOS_THRESHOLD_W-1:0] regs_los_threshold;
  logic [LOS_COUNT_W-1:0] regs_los_count;

  // Commit, loss of signal, interrupts
  logic commit_cfg_copy;
  logic commit_cfg_finish;
  logic commit_cfg_reload;
  logic commit_regs_reload_pending;
  logic commit_cfg_scan;
  logic commit_regs_scan_pending;
  reg_word_t scan_request_beta_q;

  // Acquisition sequencer
  reg_word_t acq_regs_read_word;
  logic acq_regs_read_hit;
  logic acq_regs_read_only;
  logic acq_cfg_write;
  acq_write_t acq_cfg_fields;
  logic acq_commit_request;
  acq_step_e acq_regs_step;
  logic acq_irq_done;
  logic acq_irq_timeout;
  logic search_busy_q;
  /* verilator lint_off UNUSED */
  // Read by the bound checker only
  commit_state_e commit_state;
  /* verilator lint_on UNUSED */
  logic commit_regs_busy;
  logic commit_regs_pending;
  logic los_regs_los;
  logic los_irq_set;
  logic los_irq_clear;
  irq_vec_t event_irq_set;
  irq_vec_t irq_regs_status;
  event_count_t tr_overflow_count_q;
  event_count_t eq_singularity_count_q;
  event_count_t eq_header_count_q;
  event_count_t slip_count_x_q;
  event_count_t slip_count_y_q;

  // Unit status past the soft reset gate. The soft reset bit is a flop of control's own
  // domain, so while it reads 1 we register the units' reset status rather than anything
  // that the datapath reset is clearing, whatever the delay of that reset tree.
  fe_status_t fe_status;
  logic fe_marked;
  cdc_status_t cdc_status;
  tr_status_t tr_status;
  eq_status_t eq_status;
  foe_status_t foe_status;
  fs_status_t fs_status;
  cpr_status_t cpr_status;
  logic dm_commit_done;
  logic foe_search_busy;

  always_comb begin
    if (ctrl_soft_reset) begin
      fe_status = FE_STATUS_RESET;
      fe_marked = 1'b0;
      cdc_status = CDC_STATUS_RESET;
      tr_status = TR_STATUS_RESET;
      eq_status = EQ_STATUS_RESET;
      foe_status = FOE_STATUS_RESET;
      foe_search_busy = 1'b0;
      fs_status = FS_STATUS_RESET;
      cpr_status = CPR_STATUS_RESET;
      dm_commit_done = 1'b0;
    end else begin
      fe_status = fe_ctrl_status;
      fe_marked = fe_ctrl_marked;
      cdc_status = cdc_ctrl_status;
      tr_status = tr_ctrl_status;
      eq_status = eq_ctrl_status;
      foe_status = foe_ctrl_status;
      foe_search_busy = foe_ctrl_search_busy;
      fs_status = fs_ctrl_status;
      cpr_status = cpr_ctrl_status;
      dm_commit_done = dm_ctrl_status.commit_done;
    end
  end

  // Unit status registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_status_q <= FE_STATUS_RESET;
      fe_marked_q <= 1'b0;
      // CDC_STATUS reads 0 after rst_n by the register map, bank_ready included
      cdc_status_q <= '0;
      tr_status_q <= TR_STATUS_RESET;
      eq_status_q <= EQ_STATUS_RESET;
      foe_status_q <= FOE_STATUS_RESET;
      fs_status_q <= FS_STATUS_RESET;
      cpr_status_q <= CPR_STATUS_RESET;
      dm_commit_done_q <= 1'b0;
      foe_search_busy_q <= 1'b0;
    end else begin
      fe_status_q <= fe_status;
      fe_marked_q <= fe_marked;
      cdc_status_q <= cdc_status;
      tr_status_q <= tr_status;
      eq_status_q <= eq_status;
      foe_status_q <= foe_status;
      fs_status_q <= fs_status;
      cpr_status_q <= cpr_status;
      dm_commit_done_q <= dm_commit_done;
      foe_search_busy_q <= foe_search_busy;
    end
  end

  // FE_POWER keeps its last report through the soft reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_power_q <= '0;
    end else if (fe_status.valid) begin
      fe_power_q <= fe_status.power;
    end
  end

  // A pair report is a pulse, so the readback keeps it until the next reset of either kind.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_found_q <= 1'b0;
    end else if (ctrl_soft_reset | fs_status_q.header_found) begin
      header_found_q <= ~ctrl_soft_reset;
    end
  end

  // Scan result awaiting commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_request_beta_q <= '0;
    end else if (cdc_status_q.scan_done) begin
      scan_request_beta_q <= cdc_status_q.scan_beta;
    end
  end

  // The busy bit holds until the result has reached FOE_FREQ_BASE, several
  // cycles after the estimator's own running flag falls.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_busy_q <= 1'b0;
    end else begin
      search_busy_q <= ~ctrl_soft_reset
                       & (foe_search_busy_q | (search_busy_q & ~foe_status_q.search_done));
    end
  end

  // The estimator holds a landed result until this pulse, which comes in the
  // first cycle that ctrl_foe_cfg shows the copy.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_foe_copied <= 1'b0;
    end else begin
      ctrl_foe_copied <= foe_status_q.search_done;
    end
  end

  // Register accesses forwarded to the performance monitor
  assign ctrl_pm_write = apb_regs_write;
  assign ctrl_pm_addr  = apb_regs_addr;
  assign ctrl_pm_wdata = apb_regs_wdata;
  assign ctrl_pm_wstrb = apb_regs_wstrb;
  assign ctrl_pm_los   = los_regs_los;

  // APB slave
  fd_ctrl_apb u_apb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pready          (apb_pready),
      .apb_prdata          (apb_prdata),
      .apb_pslverr         (apb_pslverr),
      .regs_apb_read_data  (regs_apb_read_data),
      .regs_apb_read_error (regs_apb_read_error),
      .regs_apb_write_error(regs_apb_write_error),
      .regs_apb_read_wait  (pm_ctrl_read_wait),
      .pm_apb_data_valid   (pm_ctrl_data_valid),
      .pm_apb_data         (pm_ctrl_data),
      .apb_pm_read         (ctrl_pm_read),
      .apb_regs_write      (apb_regs_write),
      .apb_regs_addr       (apb_regs_addr),
      .apb_regs_wdata      (apb_regs_wdata),
      .apb_regs_wstrb      (apb_regs_wstrb)
  );

  // Configuration shadows and active set
  fd_ctrl_cfg u_cfg (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_cfg_write     (apb_regs_write),
      .apb_cfg_addr      (apb_regs_addr),
      .apb_cfg_wdata     (apb_regs_wdata),
      .apb_cfg_wstrb     (apb_regs_wstrb),
      .commit_cfg_copy   (commit_cfg_copy),
      .commit_cfg_finish (commit_cfg_finish),
      .commit_cfg_reload (commit_cfg_reload),
      .commit_cfg_scan   (commit_cfg_scan),
      .scan_cfg_beta     (scan_request_beta_q),
      .search_cfg_load   (foe_status_q.search_done),
      .search_cfg_freq   (foe_status_q.freq),
      .acq_cfg_write     (acq_cfg_write),
      .acq_cfg_fields    (acq_cfg_fields),
      .cfg_active        (cfg_active),
      .cfg_regs_read_word(cfg_regs_read_word),
      .cfg_regs_read_hit (cfg_regs_read_hit)
  );

  // Other registers and read data
  fd_ctrl_regs u_regs (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .apb_regs_write                  (apb_regs_write),
      .apb_regs_addr                   (apb_regs_addr),
      .apb_regs_wdata                  (apb_regs_wdata),
      .apb_regs_wstrb                  (apb_regs_wstrb),
      .regs_apb_read_data              (regs_apb_read_data),
      .regs_apb_read_error             (regs_apb_read_error),
      .regs_apb_write_error            (regs_apb_write_error),
      .cfg_regs_read_word              (cfg_regs_read_word),
      .cfg_regs_read_hit               (cfg_regs_read_hit),
      .acq_regs_read_word              (acq_regs_read_word),
      .acq_regs_read_hit               (acq_regs_read_hit),
      .acq_regs_read_only              (acq_regs_read_only),
      .pm_regs_read_word               (pm_ctrl_read_word),
      .pm_regs_read_hit                (pm_ctrl_read_hit),
      .pm_regs_read_only               (pm_ctrl_read_only),
      .pm_regs_read_refused            (pm_ctrl_read_refused),
      .acq_regs_step                   (acq_regs_step),
      .commit_regs_busy                (commit_regs_busy),
      .commit_regs_pending             (commit_regs_pending),
      .commit_regs_reload_pending      (commit_regs_reload_pending),
      .commit_regs_scan_pending        (commit_regs_scan_pending),
      .search_regs_busy                (search_busy_q),
      .los_regs_los                    (los_regs_los),
      .irq_regs_status                 (irq_regs_status),
      .status_regs_fe_power            (fe_power_q),
      .status_regs_cdc                 (cdc_status_q),
      .status_regs_tr                  (tr_status_q),
      .status_regs_eq                  (eq_status_q),
      .status_regs_foe                 (foe_status_q),
      .status_regs_fs                  (fs_status_q),
      .status_regs_header_found        (header_found_q),
      .status_regs_tr_overflow_count   (tr_overflow_count_q),
      .status_regs_eq_singularity_count(eq_singularity_count_q),
      .status_regs_eq_header_count     (eq_header_count_q),
      .status_regs_slip_count_x        (slip_count_x_q),
      .status_regs_slip_count_y        (slip_count_y_q),
      .regs_commit_go                  (regs_commit_go),
      .regs_commit_soft_reset_d        (regs_commit_soft_reset_d),
      .regs_ctrl_soft_reset            (ctrl_soft_reset),
      .regs_irq_enable                 (regs_irq_enable),
      .regs_irq_clear                  (regs_irq_clear),
      .regs_los_threshold              (regs_los_threshold),
      .regs_los_count                  (regs_los_count)
  );

  // Commit sequencer
  fd_ctrl_commit u_commit (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_commit_go            (regs_commit_go),
      .regs_commit_soft_reset_d  (regs_commit_soft_reset_d),
      .cdc_commit_bank_ready     (cdc_status_q.bank_ready),
      .fe_commit_marked          (fe_marked_q),
      .dm_commit_done            (dm_commit_done_q),
      .fs_commit_same_header     (fs_status_q.same_header),
      .cdc_commit_scan_done      (cdc_status_q.scan_done),
      .acq_commit_request        (acq_commit_request),
      .commit_cfg_copy           (commit_cfg_copy),
      .commit_cfg_finish         (commit_cfg_finish),
      .commit_cfg_reload         (commit_cfg_reload),
      .commit_cfg_scan           (commit_cfg_scan),
      .commit_state              (commit_state),
      .commit_regs_busy          (commit_regs_busy),
      .commit_regs_pending       (commit_regs_pending),
      .commit_regs_reload_pending(commit_regs_reload_pending),
      .commit_regs_scan_pending  (commit_regs_scan_pending),
      .ctrl_cdc_prepare          (ctrl_cdc_prepare),
      .ctrl_fe_commit            (ctrl_fe_commit)
  );

  // Acquisition sequencer
  fd_ctrl_acq u_acq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apb_acq_write         (apb_regs_write),
      .apb_acq_addr          (apb_regs_addr),
      .apb_acq_wdata         (apb_regs_wdata),
      .apb_acq_wstrb         (apb_regs_wstrb),
      .acq_regs_read_word    (acq_regs_read_word),
      .acq_regs_read_hit     (acq_regs_read_hit),
      .acq_regs_read_only    (acq_regs_read_only),
      .regs_acq_soft_reset_d (regs_commit_soft_reset_d),
      .los_acq_los           (los_regs_los),
      .los_acq_set           (los_irq_set),
      .fe_acq_block          (fe_status_q.valid),
      .fs_acq_lock           (fs_status_q.lock),
      .fs_acq_header         (fs_status_q.header_found),
      .fs_acq_swap           (fs_status_q.swap),
      .fs_acq_distance       (fs_status_q.lane_distance),
      .cdc_acq_scan_started  (cdc_status_q.scan_started),
      .cdc_acq_scan_done     (cdc_status_q.scan_done),
      .foe_acq_search_started(foe_status_q.search_started),
      .foe_acq_search_done   (foe_status_q.search_done),
      .commit_acq_copy       (commit_cfg_copy),
      .commit_acq_finish     (commit_cfg_finish),
      .commit_acq_scan       (commit_cfg_scan),
      .acq_cfg_write         (acq_cfg_write),
      .acq_cfg_fields        (acq_cfg_fields),
      .acq_commit_request    (acq_commit_request),
      .acq_regs_step         (acq_regs_step),
      .acq_irq_done          (acq_irq_done),
      .acq_irq_timeout       (acq_irq_timeout)
  );

  // Loss of signal
  fd_ctrl_los u_los (
      .clk               (clk),
      .rst_n             (rst_n),
      .fe_los_status     (fe_status_q),
      .regs_los_threshold(regs_los_threshold),
      .regs_los_count    (regs_los_count),
      .los_regs_los      (los_regs_los),
      .los_irq_set       (los_irq_set),
      .los_irq_clear     (los_irq_clear)
  );

  // Interrupt events
  always_comb begin
    event_irq_set = '0;
    event_irq_set[IRQ_LOS_SET] = los_irq_set;
    event_irq_set[IRQ_LOS_CLEAR] = los_irq_clear;
    event_irq_set[IRQ_FRAME_LOCK] = fs_status_q.locked_event;
    event_irq_set[IRQ_FRAME_UNLOCK] = fs_status_q.unlocked_event;
    event_irq_set[IRQ_TR_OVERFLOW] = tr_status_q.overflow;
    event_irq_set[IRQ_EQ_SINGULARITY] = eq_status_q.singularity;
    event_irq_set[IRQ_COMMIT_DONE] = commit_cfg_finish;
    event_irq_set[IRQ_CPR_SLIP] = cpr_status_q.slip_x | cpr_status_q.slip_y;
    event_irq_set[IRQ_CDC_SCAN_DONE] = cdc_status_q.scan_done;
    event_irq_set[IRQ_FOE_SEARCH_DONE] = foe_status_q.search_done;
    event_irq_set[IRQ_ACQ_DONE] = acq_irq_done;
    event_irq_set[IRQ_ACQ_TIMEOUT] = acq_irq_timeout;
    event_irq_set[IRQ_EQ_HEADER] = commit_cfg_reload;
  end

  // Interrupt status
  fd_ctrl_irq u_irq (
      .clk            (clk),
      .rst_n          (rst_n),
      .event_irq_set  (event_irq_set),
      .regs_irq_clear (regs_irq_clear),
      .regs_irq_enable(regs_irq_enable),
      .irq_regs_status(irq_regs_status),
      .irq            (irq)
  );

  // Overflow event count
  fd_event_counter #(
      .WIDTH(EVENT_COUNT_W)
  ) u_tr_overflow_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_event(tr_status_q.overflow),
      .count      (tr_overflow_count_q)
  );

  // Singularity event count
  fd_event_counter #(
      .WIDTH(EVENT_COUNT_W)
  ) u_eq_singularity_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_event(eq_status_q.singularity),
      .count      (eq_singularity_count_q)
  );

  // Header event count
  fd_event_counter #(
      .WIDTH(EVENT_COUNT_W)
  ) u_eq_header_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_event(commit_cfg_reload),
      .count      (eq_header_count_q)
  );

  // Slip count X
  fd_event_counter #(
      .WIDTH(EVENT_COUNT_W)
  ) u_slip_count_x (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_event(cpr_status_q.slip_x),
      .count      (slip_count_x_q)
  );

  // Slip count Y
  fd_event_counter #(
      .WIDTH(EVENT_COUNT_W)
  ) u_slip_count_y (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_event(cpr_status_q.slip_y),
      .count      (slip_count_y_q)
  );

  // Active configuration
  assign ctrl_fe_cfg = cfg_active.fe;
  assign ctrl_cdc_cfg = cfg_active.cdc;
  assign ctrl_tr_cfg = cfg_active.tr;
  assign ctrl_eq_cfg = cfg_active.eq;
  assign ctrl_foe_cfg = cfg_active.foe;
  assign ctrl_fs_cfg = cfg_active.fs;
  assign ctrl_frame_cfg = cfg_active.frame;

endmodule
