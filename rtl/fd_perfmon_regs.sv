// Address decode, register fields and read multiplexer of the performance
// monitor. Control forwards every access and merges the hit and error flags
// into its own response.
module fd_perfmon_regs
  import fd_pkg::*;
  import fd_perfmon_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   ctrl_pm_write,
    input  pm_addr_t                               ctrl_pm_addr,
    input  pm_word_t                               ctrl_pm_wdata,
    /* verilator lint_off UNUSEDSIGNAL */
    // No monitor field reaches the upper two bytes
    input  pm_strb_t                               ctrl_pm_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output pm_word_t                               pm_ctrl_read_word,
    output logic                                   pm_ctrl_read_hit,
    output logic                                   pm_ctrl_read_only,
    output logic                                   pm_ctrl_read_wait,
    output logic                                   pm_ctrl_read_refused,
    input  pm_counts_t                             snapshot_counts,
    input  pm_readbacks_t                          snapshot_readbacks,
    input  capture_status_t                        capture_status,
    input  logic                                   capture_read_valid,
    output logic                                   regs_snapshot,
    output logic                                   regs_clear,
    output logic                                   regs_start,
    output logic                                   regs_abort,
    output capture_trigger_e                       regs_trigger,
    output logic             [CAPTURE_INDEX_W-1:0] regs_index
);

  localparam int TRIGGER_W = 2;
  localparam int HI_W = ENERGY_SUM_W - PM_REG_W;

  logic hit;
  logic read_only;
  logic control_write;
  logic capture_control_write;
  logic index_write;
  logic [TRIGGER_W-1:0] trigger_merged;
  logic [CAPTURE_INDEX_W-1:0] index_merged;
  capture_trigger_e trigger_q;
  logic [CAPTURE_INDEX_W-1:0] index_q;
  pm_word_t read_word;

  // Decode
  always_comb begin
    hit = 1'b1;
    read_only = 1'b1;
    unique case (ctrl_pm_addr)
      ADDR_PM_CONTROL, ADDR_CAPTURE_CONTROL, ADDR_CAPTURE_INDEX: read_only = 1'b0;
      ADDR_PM_SLIP_COUNT, ADDR_PM_FOE_FREQ, ADDR_PM_FOE_INTEGRATOR: ;
      ADDR_PM_CDC_BETA, ADDR_PM_CDC_SCAN_BETA: ;
      ADDR_PM_PILOTS_X, ADDR_PM_DECISION_ERRORS_X, ADDR_PM_SIGNAL_X_LO, ADDR_PM_SIGNAL_X_HI: ;
      ADDR_PM_ERROR_X_LO, ADDR_PM_ERROR_X_HI: ;
      ADDR_PM_PILOTS_Y, ADDR_PM_DECISION_ERRORS_Y, ADDR_PM_SIGNAL_Y_LO, ADDR_PM_SIGNAL_Y_HI: ;
      ADDR_PM_ERROR_Y_LO, ADDR_PM_ERROR_Y_HI: ;
      ADDR_CAPTURE_STATUS, ADDR_CAPTURE_FIRST, ADDR_CAPTURE_DATA: ;
      default: begin
        hit = 1'b0;
        read_only = 1'b0;
      end
    endcase
  end

  assign pm_ctrl_read_hit = hit;
  assign pm_ctrl_read_only = read_only;
  assign pm_ctrl_read_wait = (ctrl_pm_addr == ADDR_CAPTURE_DATA) && !capture_status.busy;
  assign pm_ctrl_read_refused = (ctrl_pm_addr == ADDR_CAPTURE_DATA) && capture_status.busy;

  // Writes
  assign control_write = ctrl_pm_write && (ctrl_pm_addr == ADDR_PM_CONTROL) && ctrl_pm_wstrb[0];
  assign regs_snapshot = control_write && ctrl_pm_wdata[PM_CONTROL_SNAPSHOT];
  assign regs_clear = control_write && ctrl_pm_wdata[PM_CONTROL_CLEAR];

  assign capture_control_write = ctrl_pm_write && (ctrl_pm_addr == ADDR_CAPTURE_CONTROL);
  assign trigger_merged = ctrl_pm_wstrb[0] ? ctrl_pm_wdata[TRIGGER_W-1:0] : trigger_q;
  assign regs_start = capture_control_write && ctrl_pm_wstrb[0]
                      && ctrl_pm_wdata[CAPTURE_CONTROL_START];
  assign regs_abort = capture_control_write && ctrl_pm_wstrb[0]
                      && ctrl_pm_wdata[CAPTURE_CONTROL_ABORT];

  // A trigger code above the range stores the slip trigger
  always_comb begin
    if (trigger_merged > TRIGGER_W'(TRIGGER_SLIP)) begin
      regs_trigger = TRIGGER_SLIP;
    end else begin
      regs_trigger = capture_trigger_e'(trigger_merged);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_q <= TRIGGER_IMMEDIATE;
    end else if (capture_control_write) begin
      trigger_q <= regs_trigger;
    end
  end

  // Capture index, advanced by every RAM read
  assign index_write = ctrl_pm_write && (ctrl_pm_addr == ADDR_CAPTURE_INDEX);
  assign index_merged[7:0] = ctrl_pm_wstrb[0] ? ctrl_pm_wdata[7:0] : index_q[7:0];
  assign index_merged[CAPTURE_INDEX_W-1:8] = ctrl_pm_wstrb[1] ?
      ctrl_pm_wdata[CAPTURE_INDEX_W-1:8] : index_q[CAPTURE_INDEX_W-1:8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (index_write) begin
      index_q <= index_merged;
    end else if (capture_read_valid) begin
      index_q <= index_q + CAPTURE_INDEX_W'(1);
    end
  end

  assign regs_index = index_q;

  // Reads
  always_comb begin
    read_word = '0;
    unique case (ctrl_pm_addr)
      ADDR_PM_SLIP_COUNT: begin
        read_word[15:0]  = snapshot_counts.x.slips;
        read_word[31:16] = snapshot_counts.y.slips;
      end
      ADDR_PM_FOE_FREQ: read_word = snapshot_readbacks.foe_freq;
      ADDR_PM_FOE_INTEGRATOR: read_word = snapshot_readbacks.foe_integrator;
      ADDR_PM_CDC_BETA: read_word = snapshot_readbacks.cdc_beta;
      ADDR_PM_CDC_SCAN_BETA: read_word = snapshot_readbacks.cdc_scan_beta;
      ADDR_PM_PILOTS_X: read_word = snapshot_counts.x.pilots;
      ADDR_PM_DECISION_ERRORS_X: read_word = snapshot_counts.x.decision_errors;
      ADDR_PM_SIGNAL_X_LO: read_word = snapshot_counts.x.signal[PM_REG_W-1:0];
      ADDR_PM_SIGNAL_X_HI: read_word = PM_REG_W'(snapshot_counts.x.signal[PM_REG_W+:HI_W]);
      ADDR_PM_ERROR_X_LO: read_word = snapshot_counts.x.error[PM_REG_W-1:0];
      ADDR_PM_ERROR_X_HI: read_word = PM_REG_W'(snapshot_counts.x.error[PM_REG_W+:HI_W]);
      ADDR_PM_PILOTS_Y: read_word = snapshot_counts.y.pilots;
      ADDR_PM_DECISION_ERRORS_Y: read_word = snapshot_counts.y.decision_errors;
      ADDR_PM_SIGNAL_Y_LO: read_word = snapshot_counts.y.signal[PM_REG_W-1:0];
      ADDR_PM_SIGNAL_Y_HI: read_word = PM_REG_W'(snapshot_counts.y.signal[PM_REG_W+:HI_W]);
      ADDR_PM_ERROR_Y_LO: read_word = snapshot_counts.y.error[PM_REG_W-1:0];
      ADDR_PM_ERROR_Y_HI: read_word = PM_REG_W'(snapshot_counts.y.error[PM_REG_W+:HI_W]);
      ADDR_CAPTURE_CONTROL: read_word = PM_REG_W'(trigger_q);
      ADDR_CAPTURE_STATUS: begin
        read_word[0] = capture_status.busy;
        read_word[1] = capture_status.running;
        read_word[2] = capture_status.done;
        read_word[3] = capture_status.aborted;
        read_word[4] = capture_status.marked;
        read_word[CAPTURE_STATUS_COUNT+:CAPTURE_COUNT_W] = capture_status.count;
      end
      ADDR_CAPTURE_FIRST: begin
        read_word[INDEX_W-1:0] = capture_status.first_index;
        read_word[CAPTURE_FIRST_LOCK] = capture_status.first_lock;
      end
      ADDR_CAPTURE_INDEX: read_word = PM_REG_W'(index_q);
      default: read_word = '0;
    endcase
  end

  assign pm_ctrl_read_word = read_word;

endmodule
