// Equalizer tap accumulators. The first stage scales the queued gradient due
// on a block into a step, and the second moves every tap for a
// centering step and then either applies the block's tap commands in their
// fixed order or adds the steps, so the taps used for a block are ready in
// the cycle after it leaves this module.
module fd_eq_taps
  import fd_pkg::*;
  import fd_equalizer_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic signed [         1:0] in_centre_step,
    input  logic                       in_tap_init,
    input  logic                       in_row_exchange,
    input  logic                       in_freeze,
    input  logic signed [         3:0] in_y_shift,
    // The X row moves by -2s instead of the Y row by 2s
    input  logic                       in_shift_x_row,
    input  logic                       in_reload,
    input  logic signed [MIRROR_W+1:0] in_mirror,
    input  logic                       in_step_use,
    input  logic        [    MU_W-1:0] in_step_mu,
    input  grad_set_t                  in_step_gradient,
    output coef_set_t                  out_coef
);

  // Local widths
  localparam int STEP_W = GRAD_W + STEP_UP;
  localparam int SCALED_W = 33;

  typedef logic signed [STEP_W-1:0] step_t;

  // Initial low-pass of the XX and YY filters in coefficient units. We start the taps with the
  // out-of-band noise rejected, because adaptation alone removes it only at the slow rate that
  // the noise power sets.
  localparam logic signed [COEF_W-1:0] INITIAL_SHAPE[TAPS] = '{
      -16'sd319,
      -16'sd318,
      16'sd715,
      16'sd392,
      -16'sd1555,
      -16'sd442,
      16'sd5280,
      16'sd8878,
      16'sd5280,
      -16'sd442,
      -16'sd1555,
      16'sd392,
      16'sd715,
      -16'sd318,
      -16'sd319
  };

  function automatic acc_set_t initial_taps();
    acc_set_t taps;
    taps = '0;
    for (int tap = 0; tap < TAPS; tap++) begin
      taps[FILTER_XX][tap].re = ACC_W'(INITIAL_SHAPE[tap]) <<< COEF_SHIFT;
      taps[FILTER_YY][tap].re = ACC_W'(INITIAL_SHAPE[tap]) <<< COEF_SHIFT;
    end
    return taps;
  endfunction

  // Initial low-pass taps
  localparam acc_set_t INITIAL = initial_taps();

  typedef step_t [FILTERS-1:0][TAPS-1:0][1:0] step_set_t;

  // Step is round(256 · gradient, mu)
  function automatic step_t scale_gradient(logic signed [GRAD_W-1:0] gradient, logic [MU_W-1:0] mu);
    logic signed [SCALED_W-1:0] scaled;
    logic signed [SCALED_W-1:0] bias;
    scaled = SCALED_W'(gradient) <<< STEP_UP;
    bias   = (mu == '0) ? '0 : SCALED_W'(1) << (mu - MU_W'(1));
    return STEP_W'((scaled + bias) >>> mu);
  endfunction

  // Steps
  step_set_t step_q1;
  logic valid_q1;
  logic tap_init_q1;
  logic row_exchange_q1;
  logic freeze_q1;
  logic signed [3:0] y_shift_q1;
  logic shift_x_row_q1;
  logic reload_q1;
  logic signed [MIRROR_W+1:0] mirror_q1;
  logic signed [1:0] centre_step_q1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int filter = 0; filter < FILTERS; filter++) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          step_q1[filter][tap][0] <= in_step_use ? scale_gradient(
              in_step_gradient[filter][tap].re, in_step_mu
          ) : '0;
          step_q1[filter][tap][1] <= in_step_use ? scale_gradient(
              in_step_gradient[filter][tap].im, in_step_mu
          ) : '0;
        end
      end
      tap_init_q1 <= in_tap_init;
      row_exchange_q1 <= in_row_exchange;
      freeze_q1 <= in_freeze;
      y_shift_q1 <= in_y_shift;
      shift_x_row_q1 <= in_shift_x_row;
      reload_q1 <= in_reload;
      mirror_q1 <= in_mirror;
      centre_step_q1 <= in_centre_step;
    end
  end

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= in_valid;
    end
  end

  // Saturating negate
  function automatic logic signed [ACC_W-1:0] negate_saturate(logic signed [ACC_W-1:0] value);
    logic signed [ACC_W-1:0] most_negative;
    most_negative = {1'b1, {(ACC_W - 1) {1'b0}}};
    return (value == most_negative) ? ~most_negative : -value;
  endfunction

  // Centering move of every filter, then commands: initialization, row
  // exchange, Y-row shift and reload
  acc_set_t taps_q;
  acc_set_t centred;
  acc_set_t initialized;
  acc_set_t exchanged;
  acc_set_t shifted;
  acc_set_t mirrored;
  acc_set_t reloaded;
  acc_set_t stepped;
  logic command;

  // Tap commands
  assign command = tap_init_q1 || row_exchange_q1 || (y_shift_q1 != '0) || reload_q1;

  always_comb begin
    for (int tap = 0; tap < TAPS; tap++) begin
      int source;
      source = tap - 2 * int'(centre_step_q1);
      for (int filter = 0; filter < FILTERS; filter++) begin
        centred[filter][tap] = (source >= 0 && source < TAPS) ? taps_q[filter][source] : '0;
      end
    end
  end

  always_comb begin
    initialized = tap_init_q1 ? INITIAL : centred;
    mirrored = '0;

    exchanged = initialized;
    if (row_exchange_q1) begin
      exchanged[FILTER_XX] = initialized[FILTER_YX];
      exchanged[FILTER_XY] = initialized[FILTER_YY];
      exchanged[FILTER_YX] = initialized[FILTER_XX];
      exchanged[FILTER_YY] = initialized[FILTER_XY];
    end

    shifted = exchanged;
    for (int tap = 0; tap < TAPS; tap++) begin
      int source;
      if (shift_x_row_q1) begin
        source = tap + 2 * int'(y_shift_q1);
        if (source >= 0 && source < TAPS) begin
          shifted[FILTER_XX][tap] = exchanged[FILTER_XX][source];
          shifted[FILTER_XY][tap] = exchanged[FILTER_XY][source];
        end else begin
          shifted[FILTER_XX][tap] = '0;
          shifted[FILTER_XY][tap] = '0;
        end
      end else begin
        source = tap - 2 * int'(y_shift_q1);
        if (source >= 0 && source < TAPS) begin
          shifted[FILTER_YX][tap] = exchanged[FILTER_YX][source];
          shifted[FILTER_YY][tap] = exchanged[FILTER_YY][source];
        end else begin
          shifted[FILTER_YX][tap] = '0;
          shifted[FILTER_YY][tap] = '0;
        end
      end
    end

    for (int tap = 0; tap < TAPS; tap++) begin
      int source;
      source = int'(mirror_q1) - tap;
      if (source >= 0 && source < TAPS) begin
        mirrored[FILTER_YX][tap].re = negate_saturate(shifted[FILTER_XY][source].re);
        mirrored[FILTER_YX][tap].im = shifted[FILTER_XY][source].im;
        mirrored[FILTER_YY][tap].re = shifted[FILTER_XX][source].re;
        mirrored[FILTER_YY][tap].im = negate_saturate(shifted[FILTER_XX][source].im);
      end else begin
        mirrored[FILTER_YX][tap] = '0;
        mirrored[FILTER_YY][tap] = '0;
      end
    end

    reloaded = shifted;
    if (reload_q1) begin
      reloaded[FILTER_YX] = mirrored[FILTER_YX];
      reloaded[FILTER_YY] = mirrored[FILTER_YY];
    end
  end

  // Steps, skipped while frozen
  always_comb begin
    stepped = centred;
    if (!freeze_q1) begin
      for (int filter = 0; filter < FILTERS; filter++) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          stepped[filter][tap].re = ACC_W
              '(fd_math_pkg::add_saturate(centred[filter][tap].re, step_q1[filter][tap][0], ACC_W));
          stepped[filter][tap].im = ACC_W
              '(fd_math_pkg::add_saturate(centred[filter][tap].im, step_q1[filter][tap][1], ACC_W));
        end
      end
    end
  end

  // Tap registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_q <= INITIAL;
    end else if (valid_q1) begin
      taps_q <= command ? reloaded : stepped;
    end
  end

  // Coefficients are the top bits
  always_comb begin
    for (int filter = 0; filter < FILTERS; filter++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        out_coef[filter][tap].re = taps_q[filter][tap].re[ACC_W-1-:COEF_W];
        out_coef[filter][tap].im = taps_q[filter][tap].im[ACC_W-1-:COEF_W];
      end
    end
  end

endmodule
