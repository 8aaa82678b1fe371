// Header anchor angle of both polarizations for blind unwrapping. At most one
// lane of a block holds the first header symbol, so its symbol and known bits
// are selected from the lanes before the product. Each product goes through a
// CORDIC of its own and waits DELAY cycles for the unwrapping.
module fd_carrier_front_anchor
  import fd_pkg::*;
  import fd_carrier_pkg::*;
#(
    parameter int DELAY = 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 in_valid,
    input  logic        [LANES-1:0]              in_anchor,
    input  cplx_t       [LANES-1:0]              in_symbol_x,
    input  cplx_t       [LANES-1:0]              in_symbol_y,
    input  known_bits_t [LANES-1:0]              in_known_x,
    input  known_bits_t [LANES-1:0]              in_known_y,
    output logic        [      1:0][PHASE_W-1:0] out_angle
);

  localparam int ANCHOR_W = ANCHOR_PRODUCT_W;

  typedef logic signed [ANCHOR_W-1:0] anchor_value_t;

  // Anchor registers
  logic anchor_select_valid_q;
  logic anchor_product_valid_q;
  cplx_t [1:0] anchor_symbol_q;
  known_bits_t [1:0] anchor_bits_q;
  anchor_value_t [1:0] anchor_re_q;
  anchor_value_t [1:0] anchor_im_q;
  cplx_t [1:0] anchor_symbol;
  known_bits_t [1:0] anchor_bits;
  logic [1:0][PHASE_W-1:0] anchor_angle;

  // Anchor symbol select
  always_comb begin
    anchor_symbol = '0;
    anchor_bits   = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (in_anchor[lane]) begin
        anchor_symbol[0] |= in_symbol_x[lane];
        anchor_symbol[1] |= in_symbol_y[lane];
        anchor_bits[0] |= in_known_x[lane];
        anchor_bits[1] |= in_known_y[lane];
      end
    end
  end

  // Anchor valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_select_valid_q  <= 1'b0;
      anchor_product_valid_q <= 1'b0;
    end else begin
      anchor_select_valid_q  <= in_valid;
      anchor_product_valid_q <= anchor_select_valid_q;
    end
  end

  // Anchor symbol register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      anchor_symbol_q <= anchor_symbol;
      anchor_bits_q   <= anchor_bits;
    end
  end

  // Product with conjugate sign pair
  for (genvar pol = 0; pol < 2; pol++) begin : g_anchor
    anchor_value_t symbol_re;
    anchor_value_t symbol_im;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the angle is used
    logic cordic_valid;
    logic [ANCHOR_W+1:0] cordic_magnitude;
    /* verilator lint_on UNUSEDSIGNAL */

    assign symbol_re = ANCHOR_W'(anchor_symbol_q[pol].re);
    assign symbol_im = ANCHOR_W'(anchor_symbol_q[pol].im);

    // Anchor product
    always_ff @(posedge clk) begin
      if (anchor_select_valid_q) begin
        anchor_re_q[pol] <= (anchor_bits_q[pol].re ? -symbol_re : symbol_re)
            + (anchor_bits_q[pol].im ? -symbol_im : symbol_im);
        anchor_im_q[pol] <= (anchor_bits_q[pol].re ? -symbol_im : symbol_im)
            - (anchor_bits_q[pol].im ? -symbol_re : symbol_re);
      end
    end

    // Anchor angle
    fd_cordic #(
        .IN_W(ANCHOR_W)
    ) u_cordic (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid     (anchor_product_valid_q),
        .in_x         (anchor_re_q[pol]),
        .in_y         (anchor_im_q[pol]),
        .out_valid    (cordic_valid),
        .out_phase    (anchor_angle[pol]),
        .out_magnitude(cordic_magnitude)
    );
  end

  // Anchor angle delay
  fd_carrier_delay #(
      .WIDTH (2 * PHASE_W),
      .CYCLES(DELAY)
  ) u_delay_anchor (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (anchor_angle),
      .out_data(out_angle)
  );

endmodule
