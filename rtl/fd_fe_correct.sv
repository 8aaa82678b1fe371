// DC removal, gain and Gram-Schmidt projection of one polarization. The loop
// state of the block is sampled with the deskewed samples and travels with
// them, so a state update for the next block never reaches this one.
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

  localparam int GAIN_FRAC = 12;
  localparam int GAIN_HALF = 1 << (GAIN_FRAC - 1);
  localparam int RHO_FRAC = 14;
  localparam int RHO_HALF = 1 << (RHO_FRAC - 1);
  localparam int DC_FRAC = 8;
  localparam int DC_HALF = 1 << (DC_FRAC - 1);
  localparam int PROJ_W = 16;
  localparam int GAIN_PRODUCT_W = FREE_W + GAIN_W + 1;
  localparam int RHO_PRODUCT_W = FREE_W + RHO_W;
  localparam int Q_PRODUCT_W = PROJ_W + GAIN_W + 1;
  localparam int DATA_MAX = (1 << (DATA_W - 1)) - 1;
  localparam int DATA_MIN = -(1 << (DATA_W - 1));

  typedef logic signed [FREE_W-1:0] free_t;
  typedef logic signed [PROJ_W-1:0] proj_t;
  typedef logic signed [GAIN_PRODUCT_W-1:0] gain_product_t;
  typedef logic signed [RHO_PRODUCT_W-1:0] rho_product_t;
  typedef logic signed [Q_PRODUCT_W-1:0] q_product_t;

  function automatic comp_t saturate(q_product_t value);
    if (value > q_product_t'(DATA_MAX)) begin
      return comp_t'(DATA_MAX);
    end else if (value < q_product_t'(DATA_MIN)) begin
      return comp_t'(DATA_MIN);
    end
    return comp_t'(value);
  endfunction

  logic [4:0] valid_q;
  logic signed [FREE_W-1:0] dc_used_i;
  logic signed [FREE_W-1:0] dc_used_q;
  free_t [SPB-1:0] free_i_q;
  free_t [SPB-1:0] free_q_q;
  logic [GAIN_W-1:0] gain_i_q;
  logic [GAIN_W-1:0] gain_q_q;
  logic [GAIN_W-1:0] gain_q_r6_q;
  logic [GAIN_W-1:0] gain_q_r7_q;
  logic signed [RHO_W-1:0] rho_q;
  gain_product_t [SPB-1:0] i_product_q;
  rho_product_t [SPB-1:0] rho_product_q;
  free_t [SPB-1:0] b_r6_q;
  comp_t [SPB-1:0] i_r7_q;
  proj_t [SPB-1:0] proj_q;
  comp_t [SPB-1:0] i_r8_q;
  q_product_t [SPB-1:0] q_product_q;
  sample_vec_t out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[3:0], in_valid};
    end
  end

  // DC subtraction
  assign dc_used_i = FREE_W'(((DC_W + 1)'(dc_i) + (DC_W + 1)'(DC_HALF)) >>> DC_FRAC);
  assign dc_used_q = FREE_W'(((DC_W + 1)'(dc_q) + (DC_W + 1)'(DC_HALF)) >>> DC_FRAC);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int n = 0; n < SPB; n++) begin
        free_i_q[n] <= free_t'($signed(in_i[n])) - dc_used_i;
        free_q_q[n] <= free_t'($signed(in_q[n])) - dc_used_q;
      end
      gain_i_q <= gain_i;
      gain_q_q <= gain_q;
      rho_q    <= rho;
    end
  end

  // Gain and projection products
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int n = 0; n < SPB; n++) begin
        i_product_q[n] <= gain_product_t'(free_i_q[n]) * gain_product_t'($signed({1'b0, gain_i_q}));
        rho_product_q[n] <= rho_product_t'(free_i_q[n]) * rho_product_t'(rho_q);
      end
      b_r6_q      <= free_q_q;
      gain_q_r6_q <= gain_q_q;
    end
  end

  // I rounding and projection difference
  gain_product_t [SPB-1:0] i_rounded;
  q_product_t [SPB-1:0] q_rounded;

  always_comb begin
    for (int n = 0; n < SPB; n++) begin
      i_rounded[n] = (i_product_q[n] + gain_product_t'(GAIN_HALF)) >>> GAIN_FRAC;
      q_rounded[n] = (q_product_q[n] + q_product_t'(GAIN_HALF)) >>> GAIN_FRAC;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int n = 0; n < SPB; n++) begin
        i_r7_q[n] <= saturate(q_product_t'(i_rounded[n]));
        proj_q[n] <= proj_t'(b_r6_q[n]) - proj_t'((rho_product_q[n]
            + rho_product_t'(RHO_HALF)) >>> RHO_FRAC);
      end
      gain_q_r7_q <= gain_q_r6_q;
    end
  end

  // Q gain product
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int n = 0; n < SPB; n++) begin
        q_product_q[n] <= q_product_t'(proj_q[n]) * q_product_t'($signed({1'b0, gain_q_r7_q}));
      end
      i_r8_q <= i_r7_q;
    end
  end

  // Q rounding and output register
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int n = 0; n < SPB; n++) begin
        out_q[n].re <= i_r8_q[n];
        out_q[n].im <= saturate(q_rounded[n]);
      end
    end
  end

  assign free_valid = valid_q[0];
  assign out_valid  = valid_q[4];
  for (genvar n = 0; n < SPB; n++) begin : g_free
    assign free_i[n] = free_i_q[n];
    assign free_q[n] = free_q_q[n];
  end
  assign out_samples = out_q;

endmodule
