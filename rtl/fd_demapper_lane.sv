// Max-log LLRs of one lane for both polarizations. Each coordinate is
// multiplied once by the gain of the lane's copy, and the 16QAM sign and
// amplitude terms are formed from that product and the outer level term.
module fd_demapper_lane
  import fd_pkg::*;
  import fd_demapper_pkg::*;
(
    input  logic                               clk,
    input  logic        [1:0]                  stage_valid,
    input  cplx_t                              in_symbol_x,
    input  cplx_t                              in_symbol_y,
    input  logic                               in_copy,
    input  logic        [1:0][1:0]             in_format,
    input  logic        [1:0][1:0][GAIN_W-1:0] in_gain,
    input  logic        [1:0][1:0][GAIN_W+9:0] in_outer_gain,
    output llr_symbol_t                        out_llr_x,
    output llr_symbol_t                        out_llr_y
);

  localparam int COMPONENTS = 4;
  localparam int PRODUCT_W = DATA_W + GAIN_W + 1;
  localparam int TERM_W = PRODUCT_W + 3;
  localparam int OUTER_LEVEL = 2 * UNIT_16QAM;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] scaled;
    logic outer;
    logic negative;
  } coordinate_t;

  // Round by the gain fraction and saturate to the LLR width
  function automatic llr_t llr_value(logic signed [TERM_W-1:0] term);
    logic signed [TERM_W-1:0] rounded;
    rounded = (term + TERM_W'(1 << (GAIN_FRAC - 1))) >>> GAIN_FRAC;
    if (rounded > TERM_W'(2 ** (LLR_W - 1) - 1)) begin
      return LLR_W'(2 ** (LLR_W - 1) - 1);
    end else if (rounded < -TERM_W'(2 ** (LLR_W - 1))) begin
      return LLR_W'(-(2 ** (LLR_W - 1)));
    end
    return LLR_W'(rounded);
  endfunction

  // Stage 1: one product per coordinate, components ordered x.re, x.im, y.re, y.im
  coordinate_t [COMPONENTS-1:0] coordinate_q;
  logic [1:0] format_q;
  logic copy_q;
  comp_t [COMPONENTS-1:0] component;

  assign component = {in_symbol_y.im, in_symbol_y.re, in_symbol_x.im, in_symbol_x.re};

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      for (int index = 0; index < COMPONENTS; index++) begin
        coordinate_q[index].scaled <= PRODUCT_W'(component[index]) * $signed(
            {1'b0, in_gain[index/2][in_copy]}
        );
        coordinate_q[index].outer <= (component[index] > DATA_W'(OUTER_LEVEL))
            || (component[index] < -DATA_W'(OUTER_LEVEL));
        coordinate_q[index].negative <= component[index][DATA_W-1];
      end
      format_q <= in_format[in_copy];
      copy_q   <= in_copy;
    end
  end

  // Stage 2: fields
  logic [COMPONENTS-1:0][1:0][LLR_W-1:0] field;

  always_comb begin
    for (int index = 0; index < COMPONENTS; index++) begin
      logic signed [TERM_W-1:0] product;
      logic signed [TERM_W-1:0] outer_term;
      logic signed [TERM_W-1:0] magnitude;
      logic signed [TERM_W-1:0] sign_term;
      product = TERM_W'(coordinate_q[index].scaled);
      outer_term = TERM_W'($signed({1'b0, in_outer_gain[index/2][copy_q]}));
      magnitude = coordinate_q[index].negative ? -product : product;
      if (!coordinate_q[index].outer) begin
        sign_term = product;
      end else if (coordinate_q[index].negative) begin
        sign_term = 2 * product + outer_term;
      end else begin
        sign_term = 2 * product - outer_term;
      end
      if (format_q == FMT_16QAM) begin
        field[index][0] = llr_value(sign_term);
        field[index][1] = llr_value(outer_term - magnitude);
      end else begin
        field[index][0] = llr_value(product);
        field[index][1] = '0;
      end
    end
  end

  // Field j is label bit j, the in-phase half first
  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      out_llr_x <= '0;
      out_llr_y <= '0;
      unique case (format_q)
        FMT_16QAM: begin
          out_llr_x[0] <= field[0][0];
          out_llr_x[1] <= field[0][1];
          out_llr_x[2] <= field[1][0];
          out_llr_x[3] <= field[1][1];
          out_llr_y[0] <= field[2][0];
          out_llr_y[1] <= field[2][1];
          out_llr_y[2] <= field[3][0];
          out_llr_y[3] <= field[3][1];
        end
        FMT_64QAM: begin
        end
        default: begin
          out_llr_x[0] <= field[0][0];
          out_llr_x[1] <= field[1][0];
          out_llr_y[0] <= field[2][0];
          out_llr_y[1] <= field[3][0];
        end
      endcase
    end
  end

endmodule
