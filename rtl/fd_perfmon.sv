// Performance monitor. It taps the corrected blocks at the carrier recovery
// output together with the pilot flags and known bits that carrier recovery
// hands over with each block, and adds the pilots' signal and error energies,
// decision errors and the slips into saturating live values that software
// snapshots in one write. The first lanes of each block also feed the capture
// buffer.
module fd_perfmon
  import fd_pkg::*;
  import fd_perfmon_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 datapath_rst_n,
    input  logic                 cpr_pm_valid,
    input  symbol_block_t        cpr_pm_block,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the commit marker, the lock and the frame index are needed
    input  block_tag_t           cpr_pm_tag,
    input  frame_tag_t           cpr_pm_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cpr_status_t          cpr_pm_status,
    input  pilot_refs_t          cpr_pm_pilots,
    /* verilator lint_off UNUSEDSIGNAL */
    // The event bits of these structs go to control instead
    input  foe_status_t          foe_pm_status,
    input  cdc_status_t          cdc_pm_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [31:0] foe_pm_integrator,
    input  logic          [31:0] ctrl_pm_cdc_beta,
    input  logic                 ctrl_pm_soft_reset,
    input  logic                 ctrl_pm_los,
    input  logic                 ctrl_pm_write,
    input  pm_addr_t             ctrl_pm_addr,
    input  pm_word_t             ctrl_pm_wdata,
    input  pm_strb_t             ctrl_pm_wstrb,
    input  logic                 ctrl_pm_read,
    output pm_word_t             pm_ctrl_read_word,
    output logic                 pm_ctrl_read_hit,
    output logic                 pm_ctrl_read_only,
    output logic                 pm_ctrl_read_wait,
    output logic                 pm_ctrl_read_refused,
    output logic                 pm_ctrl_data_valid,
    output pm_word_t             pm_ctrl_data
);

  localparam int PILOT_LAT = 6;

  // Input registers
  typedef struct packed {
    logic [INDEX_W-1:0] index;
    logic lock;
    logic commit;
    logic slip_x;
    logic slip_y;
    pilot_refs_t pilots;
  } side_t;

  logic in_valid_q;
  symbol_block_t in_block_q;
  side_t in_side_q;

  always_ff @(posedge clk or negedge datapath_rst_n) begin
    if (!datapath_rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= cpr_pm_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cpr_pm_valid) begin
      in_block_q <= cpr_pm_block;
      in_side_q.index <= cpr_pm_frame.index;
      in_side_q.lock <= cpr_pm_frame.lock;
      in_side_q.commit <= cpr_pm_tag.commit;
      in_side_q.slip_x <= cpr_pm_status.slip_x;
      in_side_q.slip_y <= cpr_pm_status.slip_y;
      in_side_q.pilots <= cpr_pm_pilots;
    end
  end

  // Slips alongside the pilot pipeline
  logic [PILOT_LAT-1:0] slip_x_q;
  logic [PILOT_LAT-1:0] slip_y_q;

  always_ff @(posedge clk or negedge datapath_rst_n) begin
    if (!datapath_rst_n) begin
      slip_x_q <= '0;
      slip_y_q <= '0;
    end else begin
      slip_x_q <= {slip_x_q[PILOT_LAT-2:0], in_valid_q && in_side_q.slip_x};
      slip_y_q <= {slip_y_q[PILOT_LAT-2:0], in_valid_q && in_side_q.slip_y};
    end
  end

  // Pilot measurements per polarization
  logic [LANES-1:0] locked_pilot;
  logic pilot_x_valid;
  logic pilot_y_valid;
  pilot_sums_t pilot_x;
  pilot_sums_t pilot_y;

  assign locked_pilot = in_side_q.lock ? in_side_q.pilots.pilot : '0;

  fd_perfmon_pilot u_pilot_x (
      .clk      (clk),
      .rst_n    (datapath_rst_n),
      .in_valid (in_valid_q),
      .in_symbol(in_block_q.x),
      .in_pilot (locked_pilot),
      .in_bit_re(in_side_q.pilots.x_re),
      .in_bit_im(in_side_q.pilots.x_im),
      .out_valid(pilot_x_valid),
      .out_sums (pilot_x)
  );

  fd_perfmon_pilot u_pilot_y (
      .clk      (clk),
      .rst_n    (datapath_rst_n),
      .in_valid (in_valid_q),
      .in_symbol(in_block_q.y),
      .in_pilot (locked_pilot),
      .in_bit_re(in_side_q.pilots.y_re),
      .in_bit_im(in_side_q.pilots.y_im),
      .out_valid(pilot_y_valid),
      .out_sums (pilot_y)
  );

  // Readbacks as control registers them
  pm_readbacks_t readbacks_q;
  pm_readbacks_t readbacks;

  // While the soft reset bit reads 1 we register the reset status, as control does, rather
  // than values that the datapath reset is clearing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readbacks_q <= PM_READBACKS_RESET;
    end else if (ctrl_pm_soft_reset) begin
      readbacks_q <= PM_READBACKS_RESET;
    end else begin
      readbacks_q.foe_freq <= foe_pm_status.freq;
      readbacks_q.foe_integrator <= foe_pm_integrator;
      readbacks_q.cdc_scan_beta <= cdc_pm_status.scan_beta;
    end
  end

  always_comb begin
    readbacks = readbacks_q;
    readbacks.cdc_beta = ctrl_pm_cdc_beta;
  end

  // Live values and snapshot
  logic live_valid;
  logic regs_snapshot;
  logic regs_clear;
  /* verilator lint_off UNUSEDSIGNAL */
  // The live values are for the bound checker
  pm_counts_t live_counts;
  /* verilator lint_on UNUSEDSIGNAL */
  pm_counts_t snapshot_counts;
  pm_readbacks_t snapshot_readbacks;

  // The valid also selects the block's sums and slip bits, so gating it keeps the whole
  // update out of the live values while the soft reset bit is set.
  assign live_valid = kept_update(ctrl_pm_soft_reset, pilot_x_valid);

  fd_perfmon_live u_live (
      .clk               (clk),
      .rst_n             (rst_n),
      .pilot_valid       (live_valid),
      .pilot_x           (pilot_x),
      .pilot_y           (pilot_y),
      .slip_x            (slip_x_q[PILOT_LAT-1]),
      .slip_y            (slip_y_q[PILOT_LAT-1]),
      .readbacks         (readbacks),
      .regs_snapshot     (regs_snapshot),
      .regs_clear        (regs_clear),
      .live_counts       (live_counts),
      .snapshot_counts   (snapshot_counts),
      .snapshot_readbacks(snapshot_readbacks)
  );

  // Capture buffer
  logic regs_start;
  logic regs_abort;
  capture_trigger_e regs_trigger;
  logic [CAPTURE_INDEX_W-1:0] regs_index;
  capture_status_t capture_status;

  fd_perfmon_capture u_capture (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_valid          (in_valid_q),
      .in_block          (in_block_q),
      .in_commit         (in_side_q.commit),
      .in_index          (in_side_q.index),
      .in_lock           (in_side_q.lock),
      .in_slip           (in_side_q.slip_x || in_side_q.slip_y),
      .regs_start        (regs_start),
      .regs_abort        (regs_abort),
      .regs_trigger      (regs_trigger),
      .regs_read         (ctrl_pm_read),
      .regs_index        (regs_index),
      .ctrl_soft_reset   (ctrl_pm_soft_reset),
      .ctrl_los          (ctrl_pm_los),
      .capture_status    (capture_status),
      .capture_read_valid(pm_ctrl_data_valid),
      .capture_read_word (pm_ctrl_data)
  );

  // Registers
  fd_perfmon_regs u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_pm_write       (ctrl_pm_write),
      .ctrl_pm_addr        (ctrl_pm_addr),
      .ctrl_pm_wdata       (ctrl_pm_wdata),
      .ctrl_pm_wstrb       (ctrl_pm_wstrb),
      .pm_ctrl_read_word   (pm_ctrl_read_word),
      .pm_ctrl_read_hit    (pm_ctrl_read_hit),
      .pm_ctrl_read_only   (pm_ctrl_read_only),
      .pm_ctrl_read_wait   (pm_ctrl_read_wait),
      .pm_ctrl_read_refused(pm_ctrl_read_refused),
      .snapshot_counts     (snapshot_counts),
      .snapshot_readbacks  (snapshot_readbacks),
      .capture_status      (capture_status),
      .capture_read_valid  (pm_ctrl_data_valid),
      .regs_snapshot       (regs_snapshot),
      .regs_clear          (regs_clear),
      .regs_start          (regs_start),
      .regs_abort          (regs_abort),
      .regs_trigger        (regs_trigger),
      .regs_index          (regs_index)
  );

endmodule
