// Max-log LLRs of one lane for both polarizations. Each coordinate is
// multiplied once by the gain of the lane's copy, and every term is that
// product times a small factor plus level products c·u·G from the gain stage.
// The last stage saturates and places the fields of the format.
module fd_demapper_lane
  import fd_pkg::*;
  import fd_demapper_pkg::*;
(
    input  logic                                        clk,
    input  logic        [LANE_LAT-1:0]                  stage_valid,
    input  cplx_t                                       in_symbol_x,
    input  cplx_t                                       in_symbol_y,
    input  logic                                        in_copy,
    input  logic        [         1:0][1:0]             in_format,
    input  logic        [         1:0][1:0][GAIN_W-1:0] in_gain,
    input  level_set_t  [         1:0][1:0]             in_level,
    output llr_symbol_t                                 out_llr_x,
    output llr_symbol_t                                 out_llr_y
);

  // Local sizes
  localparam int COMPONENTS = 4;
  localparam int TERMS = 3;
  localparam int PRODUCT_W = DATA_W + GAIN_W + 1;
  localparam int TERM_W = 32;
  localparam int SCALED_W = TERM_W - GAIN_FRAC;
  localparam int THRESHOLD_16QAM = 2 * UNIT_16QAM;
  localparam logic signed [TERM_W-1:0] ROUND_HALF = TERM_W'(1 << (GAIN_FRAC - 1));

  // Term types
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] scaled;
    logic [1:0] region;
    logic negative;
  } coordinate_t;

  // Region and saturation
  function automatic logic outside(comp_t value, comp_t threshold);
    return (value > threshold) || (value < -threshold);
  endfunction

  function automatic llr_t saturate(scaled_t value);
    return LLR_W'(fd_math_pkg::saturate(value, LLR_W));
  endfunction

  // Stage 1 coordinate products
  coordinate_t [COMPONENTS-1:0] coordinate_q1;
  logic [1:0] format_q1;
  logic copy_q1;
  comp_t [COMPONENTS-1:0] component;
  logic [1:0] format;

  // Coordinate components
  assign component = {in_symbol_y.im, in_symbol_y.re, in_symbol_x.im, in_symbol_x.re};
  assign format = in_format[in_copy];

  // Coordinate register
  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      for (int index = 0; index < COMPONENTS; index++) begin
        coordinate_q1[index].scaled <= PRODUCT_W'(component[index]) * $signed(
            {1'b0, in_gain[index/2][in_copy]}
        );
        coordinate_q1[index].negative <= component[index][DATA_W-1];
        unique case (format)
          FMT_16QAM: begin
            coordinate_q1[index].region <= {
              1'b0, outside(component[index], DATA_W'(THRESHOLD_16QAM))
            };
          end
          FMT_64QAM: begin
            if (outside(component[index], DATA_W'(6 * UNIT_64QAM))) begin
              coordinate_q1[index].region <= 2'd3;
            end else if (outside(component[index], DATA_W'(4 * UNIT_64QAM))) begin
              coordinate_q1[index].region <= 2'd2;
            end else if (outside(component[index], DATA_W'(2 * UNIT_64QAM))) begin
              coordinate_q1[index].region <= 2'd1;
            end else begin
              coordinate_q1[index].region <= 2'd0;
            end
          end
          default: coordinate_q1[index].region <= 2'd0;
        endcase
      end
      format_q1 <= format;
      copy_q1   <= in_copy;
    end
  end

  // Stage 2 terms
  // The rounding half is added and the terms are kept above the gain fraction.
  // Each is at most a three-input sum, or a sum and a folded magnitude (bit 1).
  scaled_t [COMPONENTS-1:0][TERMS-1:0] term_q2;
  logic [1:0] format_q2;
  term_t [COMPONENTS-1:0][TERMS-1:0] term;

  // Terms per component
  always_comb begin
    for (int index = 0; index < COMPONENTS; index++) begin
      level_set_t levels;
      term_t scaled;
      term_t sign_product;
      term_t sign_level;
      term_t half_level;
      term_t folded;
      term_t outer_level;
      term_t outer_product;
      logic negative;

      levels   = in_level[index/2][copy_q1];
      scaled   = TERM_W'(coordinate_q1[index].scaled);
      negative = coordinate_q1[index].negative;

      // Sign, (r + 1)·P and r·(r + 1)·u·G
      unique case (coordinate_q1[index].region)
        2'd1: begin
          sign_product = 2 * scaled;
          sign_level   = TERM_W'(levels[LEVEL_2]);
        end
        2'd2: begin
          sign_product = 3 * scaled;
          sign_level   = TERM_W'(levels[LEVEL_6]);
        end
        2'd3: begin
          sign_product = 4 * scaled;
          sign_level   = TERM_W'(levels[LEVEL_12]);
        end
        default: begin
          sign_product = scaled;
          sign_level   = '0;
        end
      endcase
      term[index][0] = sign_product + (negative ? sign_level : -sign_level) + ROUND_HALF;

      // Magnitude bit 1, h = 2u or 4u
      half_level = (format_q1 == FMT_64QAM) ? TERM_W'(levels[LEVEL_4]) : TERM_W'(levels[LEVEL_2]);
      folded = scaled + (negative ? half_level : -half_level);
      if (format_q1 == FMT_64QAM) begin
        term[index][1] = (folded[TERM_W-1] ? -folded : folded) - TERM_W'(levels[LEVEL_2])
            + ROUND_HALF;
      end else begin
        term[index][1] = (negative ? folded : -folded) + ROUND_HALF;
      end

      // 64QAM magnitude bit 2
      unique case (coordinate_q1[index].region)
        2'd0: begin
          outer_level   = TERM_W'(levels[LEVEL_6]);
          outer_product = 2 * scaled;
        end
        2'd3: begin
          outer_level   = TERM_W'(levels[LEVEL_10]);
          outer_product = 2 * scaled;
        end
        default: begin
          outer_level   = TERM_W'(levels[LEVEL_4]);
          outer_product = scaled;
        end
      endcase
      term[index][2] = outer_level + (negative ? outer_product : -outer_product) + ROUND_HALF;
    end
  end

  // Term register
  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      for (int index = 0; index < COMPONENTS; index++) begin
        for (int field = 0; field < TERMS; field++) begin
          term_q2[index][field] <= SCALED_W'(term[index][field] >>> GAIN_FRAC);
        end
      end
      format_q2 <= format_q1;
    end
  end

  // Stage 3 saturation and fields
  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      out_llr_x <= '0;
      out_llr_y <= '0;
      unique case (format_q2)
        FMT_64QAM: begin
          for (int field = 0; field < TERMS; field++) begin
            out_llr_x[field] <= saturate(term_q2[0][field]);
            out_llr_x[TERMS+field] <= saturate(term_q2[1][field]);
            out_llr_y[field] <= saturate(term_q2[2][field]);
            out_llr_y[TERMS+field] <= saturate(term_q2[3][field]);
          end
        end
        FMT_16QAM: begin
          for (int field = 0; field < 2; field++) begin
            out_llr_x[field]   <= saturate(term_q2[0][field]);
            out_llr_x[2+field] <= saturate(term_q2[1][field]);
            out_llr_y[field]   <= saturate(term_q2[2][field]);
            out_llr_y[2+field] <= saturate(term_q2[3][field]);
          end
        end
        default: begin
          out_llr_x[0] <= saturate(term_q2[0][0]);
          out_llr_x[1] <= saturate(term_q2[1][0]);
          out_llr_y[0] <= saturate(term_q2[2][0]);
          out_llr_y[1] <= saturate(term_q2[3][0]);
        end
      endcase
    end
  end

endmodule
