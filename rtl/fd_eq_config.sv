// Configuration of the equalizer's blocks. The copy of eq_cfg_t loads on the
// marked block, which sees the new configuration itself, and every later
// block sees the copy. Beside it we count the blocks since the last centering
// step and the run of DD blocks, which decide whether a queued gradient may
// still land, and choose the row that a Y-row shift moves.
module fd_eq_config
  import fd_pkg::*;
  import fd_equalizer_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           in_valid,
    input  logic                                           in_marked,
    input  logic signed [            1:0]                  in_centre_step,
    input  eq_cfg_t                                        in_active_cfg,
    input  logic        [            1:0][TAP_INDEX_W-1:0] in_main_tap,
    output eq_cfg_t                                        out_cfg,
    output logic        [BLOCK_AGE_W-1:0]                  out_centre_age,
    output logic signed [            1:0]                  out_last_centre_step,
    output logic        [BLOCK_AGE_W-1:0]                  out_dd_run,
    output logic                                           out_shift_x_row
);

  // Configuration copy
  eq_cfg_t cfg_q;
  eq_cfg_t block_cfg;

  assign block_cfg = in_marked ? in_active_cfg : cfg_q;

  fd_cfg_copy #(
      .WIDTH($bits(eq_cfg_t))
  ) u_cfg_copy (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (in_marked),
      .load_index(1'b0),
      .active_cfg(in_active_cfg),
      .copy_cfg  (cfg_q)
  );

  assign out_cfg = block_cfg;

  // Blocks since the last centering step, saturating. Gradients formed
  // before a step are discarded, and a reload found before it moves with the X row.
  logic [BLOCK_AGE_W-1:0] centre_age_q;
  logic [BLOCK_AGE_W-1:0] centre_age;
  logic signed [1:0] last_centre_step_q;
  logic signed [1:0] last_centre_step;

  assign centre_age = (in_centre_step != '0) ? '0 : centre_age_q;
  assign last_centre_step = (in_centre_step != '0) ? in_centre_step : last_centre_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      centre_age_q       <= BLOCK_AGE_W'(BLOCK_AGE_MAX);
      last_centre_step_q <= '0;
    end else if (in_valid) begin
      centre_age_q <= (centre_age == BLOCK_AGE_W'(BLOCK_AGE_MAX)) ? centre_age : centre_age + 1'b1;
      last_centre_step_q <= last_centre_step;
    end
  end

  assign out_centre_age       = centre_age;
  assign out_last_centre_step = last_centre_step;

  // Consecutive DD blocks up to the newest, saturating. A DD gradient is used
  // only if every block after its own, up to the one it lands on, is DD.
  logic [BLOCK_AGE_W-1:0] dd_run_q;
  logic [BLOCK_AGE_W-1:0] dd_run;

  assign dd_run = !in_valid ? dd_run_q : (block_cfg.mode != EQ_DD) ? '0
      : (dd_run_q == BLOCK_AGE_W'(BLOCK_AGE_MAX)) ? dd_run_q : dd_run_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dd_run_q <= '0;
    end else if (in_valid) begin
      dd_run_q <= dd_run;
    end
  end

  assign out_dd_run = dd_run;

  // Row moved by a Y-row shift. The Y row moves by 2s taps unless its main
  // tap would leave the filter while the X row, moved by -2s instead, keeps
  // its own. Either move gives the same distance between the outputs, and a
  // row that already sits at an edge must not lose its main tap. The main
  // taps are those of the block DELAY_EQ_SHORT earlier, moved with any
  // centering step since.
  localparam int LANDING_W = TAP_INDEX_W + 3;
  localparam int LANDING_LOW = 0;
  localparam int LANDING_HIGH = TAPS - 1;

  logic signed [LANDING_W-1:0] main_tap_moved[2];
  logic signed [LANDING_W-1:0] main_tap_x;
  logic signed [LANDING_W-1:0] main_tap_y;
  logic signed [LANDING_W-1:0] landing_x;
  logic signed [LANDING_W-1:0] landing_y;

  always_comb begin
    for (int row = 0; row < 2; row++) begin
      main_tap_moved[row] = $signed(LANDING_W'(in_main_tap[row])) +
          ((centre_age < BLOCK_AGE_W'(DELAY_EQ_SHORT)) ? LANDING_W'(2 * last_centre_step) : '0);
    end
    if (block_cfg.tap_init) begin
      main_tap_x = LANDING_W'(CENTER_TAP);
      main_tap_y = LANDING_W'(CENTER_TAP);
    end else if (block_cfg.row_exchange) begin
      main_tap_x = main_tap_moved[1];
      main_tap_y = main_tap_moved[0];
    end else begin
      main_tap_x = main_tap_moved[0];
      main_tap_y = main_tap_moved[1];
    end
    landing_x = main_tap_x - LANDING_W'(2 * block_cfg.y_shift);
    landing_y = main_tap_y + LANDING_W'(2 * block_cfg.y_shift);
    out_shift_x_row = (landing_y < LANDING_W'(LANDING_LOW) || landing_y > LANDING_W'(LANDING_HIGH))
        && landing_x >= LANDING_W'(LANDING_LOW) && landing_x <= LANDING_W'(LANDING_HIGH);
  end

endmodule
