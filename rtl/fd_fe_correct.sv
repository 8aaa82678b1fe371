// DC removal, gain and Gram-Schmidt projection of one polarization. The block's
// loop state is sampled with the deskewed samples and travels with them, so a
// state update for the next block never reaches this one.
module fd_fe_correct
  import fd_pkg::*;
#(
    localparam int IN_W   = 13,
    localparam int DC_W   = 21,
    localparam int FREE_W = 14,
    localparam int GAIN_W = 16,
    localparam int RHO_W  = 16
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 in_valid,
    input  logic        [   SPB-1:0][  IN_W-1:0] in_i,
    input  logic        [   SPB-1:0][  IN_W-1:0] in_q,
    input  logic signed [  DC_W-1:0]             dc_i,
    input  logic signed [  DC_W-1:0]             dc_q,
    input  logic        [GAIN_W-1:0]             gain_i,
    input  logic        [GAIN_W-1:0]             gain_q,
    input  logic signed [ RHO_W-1:0]             rho,
    output logic                                 free_valid,
    output logic        [   SPB-1:0][FREE_W-1:0] free_i,
    output logic        [   SPB-1:0][FREE_W-1:0] free_q,
    output logic                                 out_valid,
    output sample_vec_t                          out_samples
);

  // Local sizes
  localparam int DC_FRAC = 8;
  localparam int DC_HALF = 1 << (DC_FRAC - 1);
  localparam int GROUP_SAMPLES = 2;
  localparam int GROUPS = SPB / GROUP_SAMPLES;

  // Stage registers
  logic [4:0] valid_q;
  logic signed [FREE_W-1:0] dc_used_i;
  logic signed [FREE_W-1:0] dc_used_q;
  logic [GAIN_W-1:0] gain_i_q;
  logic [GAIN_W-1:0] gain_q_q;
  logic [GAIN_W-1:0] gain_q_q6;
  logic [GAIN_W-1:0] gain_q_q7;
  logic signed [RHO_W-1:0] rho_q;

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[3:0], in_valid};
    end
  end

  // DC estimates and block gains
  assign dc_used_i = FREE_W'(((DC_W + 1)'(dc_i) + (DC_W + 1)'(DC_HALF)) >>> DC_FRAC);
  assign dc_used_q = FREE_W'(((DC_W + 1)'(dc_q) + (DC_W + 1)'(DC_HALF)) >>> DC_FRAC);

  // Loop state register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      gain_i_q <= gain_i;
      gain_q_q <= gain_q;
      rho_q    <= rho;
    end
    if (valid_q[0]) begin
      gain_q_q6 <= gain_q_q;
    end
    if (valid_q[1]) begin
      gain_q_q7 <= gain_q_q6;
    end
  end

  // Correction per sample. Every pair of samples has its own copy of the valid
  // pipeline, so one flop enables about 150 register bits instead of the
  // whole block. The synthesis flow keeps every *_replica_q flop apart.
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    logic [3:0] valid_replica_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_replica_q <= '0;
      end else begin
        valid_replica_q <= {valid_replica_q[2:0], in_valid};
      end
    end

    for (genvar slot = 0; slot < GROUP_SAMPLES; slot++) begin : g_sample
      localparam int N = group * GROUP_SAMPLES + slot;

      fd_fe_correct_sample u_sample (
          .clk        (clk),
          .stage_valid({valid_replica_q, in_valid}),
          .in_i       (in_i[N]),
          .in_q       (in_q[N]),
          .dc_i       (dc_used_i),
          .dc_q       (dc_used_q),
          .gain_i     (gain_i_q),
          .gain_q     (gain_q_q7),
          .rho        (rho_q),
          .free_i     (free_i[N]),
          .free_q     (free_q[N]),
          .out_sample (out_samples[N])
      );
    end
  end

  // Output assignments
  assign free_valid = valid_q[0];
  assign out_valid  = valid_q[4];

endmodule
