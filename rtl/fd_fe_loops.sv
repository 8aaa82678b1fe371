// DC, gain and projection loops of the front end. The sums of every block are
// written to a small buffer addressed by seq, and block m reads the sums of
// block m - FE_LOOP_DELAY to step its state once. The sums, the buffer and
// the state are modules of their own.
module fd_fe_loops
  import fd_pkg::*;
#(
    localparam int FREE_W = 14,
    localparam int DC_W   = 21,
    localparam int GAIN_W = 16,
    localparam int RHO_W  = 16,
    localparam int ADDR_W = 4
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    // Buffer read at acceptance
    input  logic                                               read_valid,
    input  logic          [ADDR_W-1:0]                         read_addr,
    // Input register configuration
    input  logic                                               first_valid,
    input  logic          [       3:0]                         first_dc_shift,
    input  logic          [       3:0]                         first_orth_shift,
    input  logic          [      23:0]                         first_power_target,
    // Second register configuration
    input  logic                                               second_warm,
    input  logic                                               second_dc_enable,
    input  logic                                               second_gain_enable,
    input  logic                                               second_orth_enable,
    input  logic          [       3:0]                         second_gain_shift,
    // DC-free samples
    input  logic                                               free_valid,
    input  logic          [ SEQ_W-1:0]                         free_seq,
    input  logic          [       3:0][   SPB-1:0][FREE_W-1:0] free_samples,
    // Output samples
    input  logic                                               out_valid,
    input  sample_block_t                                      out_block,
    // State in deskew sum register
    output logic          [       3:0][  DC_W-1:0]             dc,
    output logic          [       3:0][GAIN_W-1:0]             gain,
    output logic          [       1:0][ RHO_W-1:0]             rho,
    // Buffer tags for checker
    output logic                                               write_valid,
    output logic                                               write_offset_valid,
    output logic          [ SEQ_W-1:0]                         read_stored_seq,
    output logic                                               free_sum_check,
    output logic          [ SEQ_W-1:0]                         free_sum_seq
);

  // Local sizes
  localparam int TRIBUTARIES = 4;
  localparam int POLS = 2;
  localparam int SPB_LOG = $clog2(SPB);
  localparam int DEPTH = 1 << ADDR_W;
  localparam int FREE_SUM_W = FREE_W + SPB_LOG;
  localparam int POWER_SUM_W = 2 * DATA_W + SPB_LOG;

  // Buffer word
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic [TRIBUTARIES-1:0][FREE_SUM_W-1:0] offset;
    logic [TRIBUTARIES-1:0][POWER_SUM_W-1:0] power;
    logic [POLS-1:0][POWER_SUM_W-1:0] correlation;
  } sums_t;

  // Offset sums
  logic offset_valid;
  logic [SEQ_W-1:0] offset_seq;
  logic [TRIBUTARIES-1:0][FREE_SUM_W-1:0] offset_sums;

  fd_fe_offset_sums u_offset_sums (
      .clk         (clk),
      .rst_n       (rst_n),
      .free_valid  (free_valid),
      .free_seq    (free_seq),
      .free_samples(free_samples),
      .tree_valid  (free_sum_check),
      .tree_seq    (free_sum_seq),
      .sum_valid   (offset_valid),
      .sum_seq     (offset_seq),
      .sums        (offset_sums)
  );

  // Power and correlation sums per polarization
  // Only polarization 0 drives the buffer write.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [POLS-1:0] power_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [POLS-1:0][2:0][POWER_SUM_W-1:0] power_sums;
  sample_vec_t [POLS-1:0] out_samples;

  assign out_samples[0] = out_block.x;
  assign out_samples[1] = out_block.y;

  for (genvar p = 0; p < POLS; p++) begin : g_power
    fd_fe_power_sums u_power_sums (
        .clk        (clk),
        .rst_n      (rst_n),
        .out_valid  (out_valid),
        .out_samples(out_samples[p]),
        .sum_valid  (power_valid[p]),
        .sums       (power_sums[p])
    );
  end

  // Loop buffer, addressed by seq
  sums_t write_data;
  sums_t read_data;

  // Buffer write word
  always_comb begin
    write_data.seq = offset_seq;
    write_data.offset = offset_sums;
    write_data.power[0] = power_sums[0][0];
    write_data.power[1] = power_sums[0][1];
    write_data.power[2] = power_sums[1][0];
    write_data.power[3] = power_sums[1][1];
    write_data.correlation[0] = power_sums[0][2];
    write_data.correlation[1] = power_sums[1][2];
  end

  // Loop sum buffer
  fd_ram_1r1w #(
      .WIDTH($bits(sums_t)),
      .DEPTH(DEPTH)
  ) u_buffer (
      .clk         (clk),
      .write_enable(power_valid[0]),
      .write_addr  (write_data.seq[ADDR_W-1:0]),
      .write_data  (write_data),
      .read_enable (read_valid),
      .read_addr   (read_addr),
      .read_data   (read_data)
  );

  // Buffer tags
  assign write_valid        = power_valid[0];
  assign write_offset_valid = offset_valid;
  assign read_stored_seq    = read_data.seq;

  // Loop state
  fd_fe_loop_state u_state (
      .clk               (clk),
      .rst_n             (rst_n),
      .first_valid       (first_valid),
      .first_dc_shift    (first_dc_shift),
      .first_orth_shift  (first_orth_shift),
      .first_power_target(first_power_target),
      .second_warm       (second_warm),
      .second_dc_enable  (second_dc_enable),
      .second_gain_enable(second_gain_enable),
      .second_orth_enable(second_orth_enable),
      .second_gain_shift (second_gain_shift),
      .sum_offset        (read_data.offset),
      .sum_power         (read_data.power),
      .sum_correlation   (read_data.correlation),
      .dc                (dc),
      .gain              (gain),
      .rho               (rho)
  );

endmodule
