// Acquisition sequencer. It steps from signal detect to decision-directed
// tracking, writes each step's fields into the shadows and asks for a commit.
// It leaves a step on the step's event, or after its dwell once that commit has
// finished, and timeouts and loss of signal send it back to signal detect.
// SCAN and SEARCH end only on a result reported after their own start report,
// because a scan or search from before a restart can still be running.
module fd_ctrl_acq
  import fd_pkg::*;
  import fd_ctrl_pkg::*;
  import fd_ctrl_acq_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   apb_acq_write,
    input  reg_addr_t              apb_acq_addr,
    input  reg_word_t              apb_acq_wdata,
    input  reg_strb_t              apb_acq_wstrb,
    output reg_word_t              acq_regs_read_word,
    output logic                   acq_regs_read_hit,
    output logic                   acq_regs_read_only,
    input  logic                   regs_acq_soft_reset_d,
    input  logic                   los_acq_los,
    input  logic                   los_acq_set,
    input  logic                   fe_acq_block,
    input  logic                   fs_acq_lock,
    input  logic                   fs_acq_header,
    input  logic                   fs_acq_swap,
    input  logic signed [LANE_W:0] fs_acq_distance,
    input  logic                   cdc_acq_scan_started,
    input  logic                   cdc_acq_scan_done,
    input  logic                   foe_acq_search_started,
    input  logic                   foe_acq_search_done,
    input  logic                   commit_acq_copy,
    input  logic                   commit_acq_finish,
    input  logic                   commit_acq_scan,
    output logic                   acq_cfg_write,
    output acq_write_t             acq_cfg_fields,
    output logic                   acq_commit_request,
    output acq_step_e              acq_regs_step,
    output logic                   acq_irq_done,
    output logic                   acq_irq_timeout
);

  // Local sizes
  localparam int LIMIT_INDEX_W = $clog2(ACQ_LIMITS);
  localparam int COUNT_W = ACQ_LIMIT_W;
  localparam logic signed [LANE_W:0] SHIFT_MAX = (LANE_W + 1)'(7);
  localparam logic signed [LANE_W:0] SHIFT_MIN = -(LANE_W + 1)'(7);

  // Sequencer registers
  logic hold_q;
  logic hold_d;
  acq_limit_t [ACQ_LIMITS-1:0] limit_q;
  event_count_t timeout_count_q;
  event_count_t los_count_q;
  logic limit_hit;
  logic [LIMIT_INDEX_W-1:0] limit_write_index;

  // Soft reset, held through the cycle of the write that clears it.
  logic soft_reset_q;
  logic soft_reset_held;

  // Step state
  acq_step_e step_q;
  acq_step_e step_d;
  logic entry_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] time_count_q;
  acq_limit_t limit;
  logic limit_reached;
  logic timeout_step;
  logic exit_ready;
  logic leave;
  logic timeout;
  logic los_restart;
  logic correct;
  logic correction_write;
  logic wait_copy_q;
  logic wait_finish_q;
  logic entry_request;
  logic commit_idle;
  logic waiting;
  logic scan_started_q;
  logic scan_own_q;
  logic scan_applied_q;
  logic search_started_q;
  logic search_seen_q;
  logic step_change;

  // Register decode
  assign limit_hit = (apb_acq_addr >= ADDR_ACQ_LIMIT_FIRST)
      && (apb_acq_addr < ADDR_ACQ_LIMIT_FIRST + reg_addr_t'(4 * ACQ_LIMITS));
  assign limit_write_index = LIMIT_INDEX_W'((apb_acq_addr - ADDR_ACQ_LIMIT_FIRST) >> 2);

  // Register reads
  always_comb begin
    acq_regs_read_hit  = 1'b1;
    acq_regs_read_only = 1'b0;
    acq_regs_read_word = '0;
    if (limit_hit) begin
      acq_regs_read_word = REG_W'(limit_q[limit_write_index]);
    end else begin
      unique case (apb_acq_addr)
        ADDR_ACQ_CONTROL: acq_regs_read_word[0] = hold_q;
        ADDR_ACQ_STATUS: begin
          acq_regs_read_only = 1'b1;
          acq_regs_read_word[ACQ_STEP_W-1:0] = step_q;
          acq_regs_read_word[31:8] = count_q;
        end
        ADDR_ACQ_RESTARTS: begin
          acq_regs_read_only = 1'b1;
          acq_regs_read_word[15:0] = timeout_count_q;
          acq_regs_read_word[31:16] = los_count_q;
        end
        default: acq_regs_read_hit = 1'b0;
      endcase
    end
  end

  // The step follows a HOLD write at the same edge.
  always_comb begin
    hold_d = hold_q;
    if (apb_acq_write && (apb_acq_addr == ADDR_ACQ_CONTROL) && apb_acq_wstrb[0]) begin
      hold_d = apb_acq_wdata[0];
    end
  end

  // Hold register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold_d;
    end
  end

  // Step limit registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q <= ACQ_LIMIT_RESET;
    end else if (apb_acq_write && limit_hit) begin
      limit_q[limit_write_index] <= ACQ_LIMIT_W
          '(merge_bytes(REG_W'(limit_q[limit_write_index]), apb_acq_wdata, apb_acq_wstrb));
    end
  end

  // Step limit and exit conditions
  assign limit = ((step_q == ACQ_OFF) || (step_q == ACQ_DD)) ? '0
      : limit_q[LIMIT_INDEX_W'(step_q - 1'b1)];
  assign limit_reached = count_q >= limit;
  assign timeout_step = (step_q == ACQ_DETECT) || (step_q == ACQ_SCAN)
      || (step_q == ACQ_SEARCH) || (step_q == ACQ_FRAME);
  assign entry_request = entry_q && (step_q != ACQ_OFF) && (step_q != ACQ_DETECT)
      && (step_q != ACQ_FRAME);
  assign commit_idle = !entry_request && !wait_copy_q && !wait_finish_q;

  // Current step limit
  always_comb begin
    unique case (step_q)
      ACQ_DETECT: exit_ready = !los_acq_los;
      ACQ_SCAN: exit_ready = commit_idle && scan_applied_q && commit_acq_finish;
      ACQ_SEARCH: exit_ready = commit_idle && search_seen_q;
      ACQ_FRAME: exit_ready = commit_idle && fs_acq_lock;
      ACQ_TIMING, ACQ_CMA, ACQ_PILOT, ACQ_RDE: exit_ready = commit_idle && limit_reached;
      default: exit_ready = 1'b0;
    endcase
  end

  // A commit can wait up to a frame for a frame start while the synchronizer is locked, so
  // the timeout counts no block in which the step waits for a commit of its own. In SCAN
  // that includes the wait for the commit that applies its own scan.
  assign waiting = !commit_idle || ((step_q == ACQ_SCAN) && scan_own_q);

  assign los_restart = los_acq_set && (step_q != ACQ_OFF) && (step_q != ACQ_DETECT);
  assign leave = exit_ready;
  assign timeout = timeout_step && !waiting && !exit_ready && (limit != '0)
      && (time_count_q == limit);

  // Soft reset register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_reset_q <= 1'b0;
    end else begin
      soft_reset_q <= regs_acq_soft_reset_d;
    end
  end

  assign soft_reset_held = regs_acq_soft_reset_d || soft_reset_q;

  // Step order, highest priority first
  always_comb begin
    step_d = step_q;
    if (hold_d) begin
      step_d = ACQ_OFF;
    end else if (soft_reset_held || (step_q == ACQ_OFF)) begin
      step_d = ACQ_DETECT;
    end else if (los_restart) begin
      step_d = ACQ_DETECT;
    end else if (leave) begin
      step_d = acq_step_e'(step_q + 1'b1);
    end else if (timeout) begin
      step_d = ACQ_DETECT;
    end
  end

  // A timeout in DETECT stays in DETECT but restarts the count.
  assign step_change = (step_d != step_q) || acq_irq_timeout;

  // Step state register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q       <= ACQ_DETECT;
      entry_q      <= 1'b0;
      count_q      <= '0;
      time_count_q <= '0;
    end else begin
      step_q  <= step_d;
      entry_q <= (step_d != step_q) && !hold_d && !soft_reset_held;
      if (step_change || hold_d || soft_reset_held) begin
        count_q      <= '0;
        time_count_q <= '0;
      end else begin
        if (fe_acq_block && (count_q != '1)) begin
          count_q <= count_q + 1'b1;
        end
        if (fe_acq_block && !waiting && (time_count_q != '1)) begin
          time_count_q <= time_count_q + 1'b1;
        end
      end
    end
  end

  // Step fields on entry
  assign correct = (step_q == ACQ_FRAME) && commit_idle && !fs_acq_lock && fs_acq_header
      && !hold_d && !soft_reset_held && !los_restart && !timeout;
  assign correction_write = correct && (fs_acq_swap
      || ((fs_acq_distance != '0) && (fs_acq_distance >= SHIFT_MIN)
          && (fs_acq_distance <= SHIFT_MAX)));

  // Step shadow fields
  always_comb begin
    acq_cfg_fields = '0;
    acq_cfg_fields.mode = EQ_CMA;
    unique case (step_q)
      // Tracking stays off from the first commit of every pass until PILOT. The timing loop
      // stops while the scan runs, because the clock tone is noise until the dispersion is
      // compensated, and it starts again on TIMING's commit.
      ACQ_SCAN: begin
        acq_cfg_fields.scan_start = 1'b1;
        acq_cfg_fields.timing_loop_write = 1'b1;
        acq_cfg_fields.foe_track_write = 1'b1;
      end
      ACQ_TIMING: begin
        acq_cfg_fields.timing_loop_write = 1'b1;
        acq_cfg_fields.timing_loop = 1'b1;
        acq_cfg_fields.timing_track_write = 1'b1;
        acq_cfg_fields.freeze_write = 1'b1;
        acq_cfg_fields.freeze = 1'b1;
        acq_cfg_fields.tap_init = 1'b1;
      end
      ACQ_CMA: begin
        acq_cfg_fields.mode_write   = 1'b1;
        acq_cfg_fields.freeze_write = 1'b1;
      end
      ACQ_SEARCH: begin
        acq_cfg_fields.foe_track_write = 1'b1;
        acq_cfg_fields.search_start = 1'b1;
      end
      ACQ_FRAME: begin
        acq_cfg_fields.row_exchange = fs_acq_swap;
        acq_cfg_fields.y_shift_write = !fs_acq_swap;
        acq_cfg_fields.y_shift = 4'(fs_acq_distance);
      end
      ACQ_PILOT: begin
        acq_cfg_fields.foe_track_write = 1'b1;
        acq_cfg_fields.foe_track = 1'b1;
      end
      ACQ_RDE: begin
        acq_cfg_fields.mode_write = 1'b1;
        acq_cfg_fields.mode = EQ_RDE;
      end
      ACQ_DD: begin
        acq_cfg_fields.mode_write = 1'b1;
        acq_cfg_fields.mode = EQ_DD;
        acq_cfg_fields.timing_track_write = 1'b1;
        acq_cfg_fields.timing_track = 1'b1;
      end
      default: ;
    endcase
  end

  // DETECT and FRAME write nothing on entry.
  assign acq_cfg_write = (entry_q && (step_q != ACQ_DETECT) && (step_q != ACQ_FRAME)
      && (step_q != ACQ_OFF) && !hold_d && !soft_reset_held && !los_restart)
      || correction_write;
  assign acq_commit_request = acq_cfg_write;

  // Own commit tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_copy_q   <= 1'b0;
      wait_finish_q <= 1'b0;
    end else if (hold_d || soft_reset_held || step_change) begin
      wait_copy_q   <= 1'b0;
      wait_finish_q <= 1'b0;
    end else if (acq_commit_request) begin
      wait_copy_q <= 1'b1;
    end else if (wait_copy_q && commit_acq_copy) begin
      wait_copy_q   <= 1'b0;
      wait_finish_q <= 1'b1;
    end else if (wait_finish_q && commit_acq_finish) begin
      wait_finish_q <= 1'b0;
    end
  end

  // Step events. A done in the cycle of the start report, or before it, is an earlier run's.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_started_q   <= 1'b0;
      scan_own_q       <= 1'b0;
      scan_applied_q   <= 1'b0;
      search_started_q <= 1'b0;
      search_seen_q    <= 1'b0;
    end else if (step_change) begin
      scan_started_q   <= 1'b0;
      scan_own_q       <= 1'b0;
      scan_applied_q   <= 1'b0;
      search_started_q <= 1'b0;
      search_seen_q    <= 1'b0;
    end else begin
      if ((step_q == ACQ_SCAN) && cdc_acq_scan_started) begin
        scan_started_q <= 1'b1;
      end
      if ((step_q == ACQ_SCAN) && scan_started_q && cdc_acq_scan_done) begin
        scan_own_q <= 1'b1;
      end
      if ((step_q == ACQ_SCAN) && scan_own_q && commit_acq_scan) begin
        scan_applied_q <= 1'b1;
      end
      if ((step_q == ACQ_SEARCH) && foe_acq_search_started) begin
        search_started_q <= 1'b1;
      end
      if ((step_q == ACQ_SEARCH) && search_started_q && foe_acq_search_done) begin
        search_seen_q <= 1'b1;
      end
    end
  end

  // DD's own commit is its only one, so its finish is the done event.
  assign acq_irq_done = (step_q == ACQ_DD) && wait_finish_q && commit_acq_finish;
  assign acq_irq_timeout = timeout && !hold_d && !soft_reset_held && !los_restart && !leave;

  // Timeout restarts
  fd_event_counter #(
      .WIDTH(EVENT_COUNT_W)
  ) u_timeout_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_event(acq_irq_timeout),
      .count      (timeout_count_q)
  );

  // Loss of signal restarts
  fd_event_counter #(
      .WIDTH(EVENT_COUNT_W)
  ) u_los_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_event(los_restart && !hold_d && !soft_reset_held),
      .count      (los_count_q)
  );

  // Output assignments
  assign acq_regs_step = step_q;

endmodule
