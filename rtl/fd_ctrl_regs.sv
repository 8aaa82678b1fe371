// Address decode, the registers that are not shadowed, and the read
// multiplexer. It turns APB writes into the soft reset bit, the commit request,
// interrupt enables and clears and the loss-of-signal limits, and it flags
// unmapped and read-only addresses for the error response.
module fd_ctrl_regs
  import fd_pkg::*;
  import fd_ctrl_pkg::*;
  import fd_ctrl_acq_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               apb_regs_write,
    input  reg_addr_t                          apb_regs_addr,
    input  reg_word_t                          apb_regs_wdata,
    input  reg_strb_t                          apb_regs_wstrb,
    output reg_word_t                          regs_apb_read_data,
    output logic                               regs_apb_read_error,
    output logic                               regs_apb_write_error,
    input  reg_word_t                          cfg_regs_read_word,
    input  logic                               cfg_regs_read_hit,
    input  reg_word_t                          acq_regs_read_word,
    input  logic                               acq_regs_read_hit,
    input  logic                               acq_regs_read_only,
    input  reg_word_t                          pm_regs_read_word,
    input  logic                               pm_regs_read_hit,
    input  logic                               pm_regs_read_only,
    input  logic                               pm_regs_read_refused,
    input  acq_step_e                          acq_regs_step,
    input  logic                               commit_regs_busy,
    input  logic                               commit_regs_pending,
    input  logic                               commit_regs_reload_pending,
    input  logic                               commit_regs_scan_pending,
    input  logic                               search_regs_busy,
    input  logic                               los_regs_los,
    input  irq_vec_t                           irq_regs_status,
    input  logic         [        POWER_W-1:0] status_regs_fe_power,
    /* verilator lint_off UNUSED */
    // The event bits of these structs go to the interrupt logic instead.
    input  cdc_status_t                        status_regs_cdc,
    input  tr_status_t                         status_regs_tr,
    input  eq_status_t                         status_regs_eq,
    input  foe_status_t                        status_regs_foe,
    input  fs_status_t                         status_regs_fs,
    /* verilator lint_on UNUSED */
    input  logic                               status_regs_header_found,
    input  event_count_t                       status_regs_tr_overflow_count,
    input  event_count_t                       status_regs_eq_singularity_count,
    input  event_count_t                       status_regs_eq_header_count,
    input  event_count_t                       status_regs_slip_count_x,
    input  event_count_t                       status_regs_slip_count_y,
    output logic                               regs_commit_go,
    output logic                               regs_commit_soft_reset_d,
    output logic                               regs_ctrl_soft_reset,
    output irq_vec_t                           regs_irq_enable,
    output irq_vec_t                           regs_irq_clear,
    output logic         [LOS_THRESHOLD_W-1:0] regs_los_threshold,
    output logic         [    LOS_COUNT_W-1:0] regs_los_count
);

  localparam int LANE_DISTANCE_W = 8;

  // Decode results
  reg_addr_t word_addr;
  logic mapped;
  logic local_hit;
  logic local_read_only;
  reg_word_t local_read_word;
  reg_word_t write_mask;
  reg_word_t status_word;
  logic [LANE_DISTANCE_W-1:0] lane_distance_word;

  // Write strobes
  logic control_write;
  logic irq_enable_write;
  logic los_threshold_write;
  logic los_count_write;
  logic soft_reset_d;
  logic soft_reset_q;
  irq_vec_t irq_enable_q;
  logic [LOS_THRESHOLD_W-1:0] los_threshold_q;
  logic [LOS_COUNT_W-1:0] los_count_q;

  // Address decode
  assign word_addr = apb_regs_addr;

  // Local address hits
  always_comb begin
    local_hit = 1'b1;
    local_read_only = 1'b0;
    unique case (word_addr)
      ADDR_ID, ADDR_LANES, ADDR_STATUS: local_read_only = 1'b1;
      ADDR_CONTROL, ADDR_COMMIT: ;
      ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_LOS_THRESHOLD, ADDR_LOS_COUNT: ;
      ADDR_FE_POWER, ADDR_CDC_STATUS, ADDR_CDC_SCAN_BETA, ADDR_TR_CLOCK_OFFSET: begin
        local_read_only = 1'b1;
      end
      ADDR_TR_OVERFLOW_COUNT, ADDR_EQ_CENTROID, ADDR_EQ_SINGULARITY_COUNT: begin
        local_read_only = 1'b1;
      end
      ADDR_FOE_FREQ, ADDR_FS_STATUS, ADDR_CPR_SLIP_COUNT: local_read_only = 1'b1;
      default: local_hit = 1'b0;
    endcase
  end

  // A capture RAM read during a capture is refused with an error
  assign mapped = local_hit | cfg_regs_read_hit | acq_regs_read_hit | pm_regs_read_hit;
  assign regs_apb_read_error = ~mapped | pm_regs_read_refused;
  assign regs_apb_write_error = ~mapped | local_read_only
                                | (acq_regs_read_hit & acq_regs_read_only)
                                | (pm_regs_read_hit & pm_regs_read_only);

  // Register writes
  assign write_mask = strobe_mask(apb_regs_wstrb);
  assign control_write = apb_regs_write & (word_addr == ADDR_CONTROL);
  assign irq_enable_write = apb_regs_write & (word_addr == ADDR_IRQ_ENABLE);
  assign los_threshold_write = apb_regs_write & (word_addr == ADDR_LOS_THRESHOLD);
  assign los_count_write = apb_regs_write & (word_addr == ADDR_LOS_COUNT);

  // Commit request
  assign regs_commit_go = apb_regs_write & (word_addr == ADDR_COMMIT) & apb_regs_wstrb[0]
                          & apb_regs_wdata[0];

  // Interrupt clears
  always_comb begin
    regs_irq_clear = '0;
    if (apb_regs_write & (word_addr == ADDR_IRQ_STATUS)) begin
      regs_irq_clear = irq_vec_t'(apb_regs_wdata & write_mask);
    end
  end

  // Soft reset bit
  always_comb begin
    soft_reset_d = soft_reset_q;
    if (control_write & apb_regs_wstrb[0]) begin
      soft_reset_d = apb_regs_wdata[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_reset_q <= 1'b0;
    end else if (control_write) begin
      soft_reset_q <= soft_reset_d;
    end
  end

  // Interrupt enable register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (irq_enable_write) begin
      irq_enable_q <= irq_vec_t'(merge_bytes(REG_W'(irq_enable_q), apb_regs_wdata, apb_regs_wstrb))
          & IRQ_IMPLEMENTED;
    end
  end

  // LOS threshold register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      los_threshold_q <= LOS_THRESHOLD_RESET;
    end else if (los_threshold_write) begin
      los_threshold_q <=
          LOS_THRESHOLD_W'(merge_bytes(REG_W'(los_threshold_q), apb_regs_wdata, apb_regs_wstrb));
    end
  end

  // LOS count register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      los_count_q <= LOS_COUNT_RESET;
    end else if (los_count_write) begin
      los_count_q <= LOS_COUNT_W'(merge_bytes(REG_W'(los_count_q), apb_regs_wdata, apb_regs_wstrb));
    end
  end

  // Output assignments
  assign regs_commit_soft_reset_d = soft_reset_d;
  assign regs_ctrl_soft_reset = soft_reset_q;
  assign regs_irq_enable = irq_enable_q;
  assign regs_los_threshold = los_threshold_q;
  assign regs_los_count = los_count_q;

  // Read multiplexer
  always_comb begin
    status_word = '0;
    status_word[STATUS_COMMIT_BUSY] = commit_regs_busy;
    status_word[STATUS_COMMIT_PENDING] = commit_regs_pending;
    status_word[STATUS_LOS] = los_regs_los;
    status_word[STATUS_FRAME_LOCK] = status_regs_fs.lock;
    status_word[STATUS_SOFT_RESET] = soft_reset_q;
    status_word[STATUS_RELOAD_PENDING] = commit_regs_reload_pending;
    status_word[STATUS_SEARCH_BUSY] = search_regs_busy;
    status_word[STATUS_SCAN_PENDING] = commit_regs_scan_pending;
    status_word[STATUS_ACQ_STEP+:ACQ_STEP_W] = acq_regs_step;
  end

  assign lane_distance_word = LANE_DISTANCE_W'($signed(status_regs_fs.lane_distance));

  // Local read words
  always_comb begin
    local_read_word = '0;
    unique case (word_addr)
      ADDR_ID: local_read_word = ID_VALUE;
      ADDR_LANES: local_read_word = REG_W'(LANES);
      ADDR_CONTROL: local_read_word[0] = soft_reset_q;
      ADDR_STATUS: local_read_word = status_word;
      ADDR_IRQ_STATUS: local_read_word = REG_W'(irq_regs_status);
      ADDR_IRQ_ENABLE: local_read_word = REG_W'(irq_enable_q);
      ADDR_LOS_THRESHOLD: local_read_word = REG_W'(los_threshold_q);
      ADDR_LOS_COUNT: local_read_word = REG_W'(los_count_q);
      ADDR_FE_POWER: local_read_word = status_regs_fe_power;
      ADDR_CDC_STATUS: local_read_word[0] = status_regs_cdc.bank_ready;
      ADDR_CDC_SCAN_BETA: local_read_word = status_regs_cdc.scan_beta;
      ADDR_TR_CLOCK_OFFSET: local_read_word = status_regs_tr.clock_offset;
      ADDR_TR_OVERFLOW_COUNT: local_read_word = REG_W'(status_regs_tr_overflow_count);
      ADDR_EQ_CENTROID: local_read_word = REG_W'($signed(status_regs_eq.centroid));
      ADDR_EQ_SINGULARITY_COUNT: begin
        local_read_word[15:0]  = status_regs_eq_singularity_count;
        local_read_word[31:16] = status_regs_eq_header_count;
      end
      ADDR_FOE_FREQ: local_read_word = status_regs_foe.freq;
      ADDR_FS_STATUS: begin
        local_read_word[0] = status_regs_fs.lock;
        local_read_word[1] = status_regs_header_found;
        local_read_word[2] = status_regs_fs.swap;
        local_read_word[5:4] = status_regs_fs.quadrant_x;
        local_read_word[7:6] = status_regs_fs.quadrant_y;
        local_read_word[15:8] = lane_distance_word;
      end
      ADDR_CPR_SLIP_COUNT: begin
        local_read_word[15:0]  = status_regs_slip_count_x;
        local_read_word[31:16] = status_regs_slip_count_y;
      end
      default: local_read_word = '0;
    endcase
  end

  // Read data select
  always_comb begin
    if (local_hit) begin
      regs_apb_read_data = local_read_word;
    end else if (acq_regs_read_hit) begin
      regs_apb_read_data = acq_regs_read_word;
    end else if (pm_regs_read_hit) begin
      regs_apb_read_data = pm_regs_read_word;
    end else begin
      regs_apb_read_data = cfg_regs_read_word;
    end
  end

endmodule
