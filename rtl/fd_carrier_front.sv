// Phase search, ML stages and unwrapping of carrier recovery for both
// polarizations. Each window step leaves its lanes WINDOW_N_MAX lanes later in
// the stream, so the lane information is shifted alongside into the same frame.
// The first ML stage turns its products by the quarter count of the search
// offsets, so that a window across the fold is summed in one quadrant. Every
// stage has a fixed latency, and the longer side delays are RAM delay lines.
module fd_carrier_front
  import fd_pkg::*;
  import fd_carrier_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      in_valid,
    // Copies of in_valid, one per lane information slice
    input  logic        [INFO_SLICES-1:0]             in_slice_valid,
    input  lane_info_t  [LANES-1:0]                   in_info,
    output logic                                      out_valid,
    output logic        [POSITION_W-1:0]              out_position,
    output unwrap_lane_t [LANES-1:0]                  out_lane_x,
    output unwrap_lane_t [LANES-1:0]                  out_lane_y,
    // Blind advances of both polarizations, before and from the realignment point
    output logic signed [ADVANCE_SUM_W:0]             out_advance_low,
    output logic signed [ADVANCE_SUM_W:0]             out_advance_high
);

  // Sizes and step times
  localparam int HALO = WINDOW_N_MAX;
  localparam int LEVELS_W = $bits(level_pair_t) * TEST_ANGLES;

  // Step times after input
  localparam int T_METRIC = SEARCH_LAT;
  localparam int T_SEARCH = T_METRIC + WINDOW_LAT;
  localparam int T_SELECT = T_SEARCH + SELECT_LAT;
  localparam int T_ML1_PRODUCT = T_SELECT + SEARCH_COUNT_LAT;
  localparam int T_ML1_IN = T_ML1_PRODUCT - ML_PRODUCT_LAT;
  localparam int T_LEVEL = T_ML1_IN - 1;
  localparam int T_ML1_SUM = T_ML1_PRODUCT + WINDOW_LAT;
  localparam int T_ML1 = T_ML1_SUM + CORDIC_LAT;
  localparam int T_ML2_LEVEL = T_ML1 + ML_DECIDE_LAT;
  localparam int T_ML2_PRODUCT = T_ML2_LEVEL + ML_PRODUCT_LAT;
  localparam int T_ML2_SUM = T_ML2_PRODUCT + WINDOW_LAT;
  localparam int T_ML2 = T_ML2_SUM + CORDIC_LAT;
  localparam int T_OUT = T_ML2 + UNWRAP_LAT;

  typedef logic [TEST_ANGLES-1:0][$bits(level_pair_t)-1:0] levels_t;

  typedef struct packed {
    logic [PHASE_W-1:0] x;
    logic [PHASE_W-1:0] y;
  } offsets_t;

  // Valid of each time step
  logic [T_OUT:0] valid;
  logic [T_OUT:1] valid_q;

  // Valid chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[T_OUT-1:1], in_valid};
    end
  end

  assign valid = {valid_q, in_valid};

  // Valid copies. Every group of eight lanes of a polarization has its own
  // pipeline for its lane modules, and every window value, shifter, lane
  // information slice and unwrapper has its own flop, so no valid flop enables
  // more than a few thousand register bits. The synthesis flow keeps every *_replica_q flop
  // apart.
  localparam int GROUP_LANES = 8;
  localparam int GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;
  localparam int T_LANE = T_ML2_SUM;

  logic offsets_2_valid_replica_q;
  logic offsets_3_valid_replica_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offsets_2_valid_replica_q <= 1'b0;
      offsets_3_valid_replica_q <= 1'b0;
    end else begin
      offsets_2_valid_replica_q <= valid[T_ML1_IN-1];
      offsets_3_valid_replica_q <= valid[T_ML1-1];
    end
  end

  // Test angle as 16-bit offset
  function automatic logic [PHASE_W-1:0] test_angle(logic [TEST_ANGLE_W-1:0] angle);
    return {angle[TEST_ANGLE_W-1], angle[TEST_ANGLE_W-1], angle, 10'd0};
  endfunction

  // ML product turned by j^turns. This is exact because |p| <= 28672.
  function automatic logic [1:0][ML_SUM_W-1:0] quarter_turns(ml_product_t product,
                                                             logic [1:0] turns);
    logic signed [ML_SUM_W-1:0] re;
    logic signed [ML_SUM_W-1:0] im;
    re = ML_SUM_W'(product.re);
    im = ML_SUM_W'(product.im);
    case (turns)
      2'd1: quarter_turns = {re, -im};
      2'd2: quarter_turns = {-im, -re};
      2'd3: quarter_turns = {-re, im};
      default: quarter_turns = {im, re};
    endcase
  endfunction

  // Lane information in each frame
  lane_info_t [LANES-1:0] info_0_metric;
  lane_info_t [LANES-1:0] info_1;
  lane_info_t [LANES-1:0] info_1_20;
  lane_info_t [LANES-1:0] info_1_product;
  lane_info_t [LANES-1:0] info_2_41;
  lane_info_t [LANES-1:0] info_2_product;
  lane_info_t [LANES-1:0] info_3;
  lane_info_t [LANES-1:0] info_3_66;
  /* verilator lint_off UNUSEDSIGNAL */
  // The offset shifters use the frame valids, which the valid chain already holds.
  logic shift_offsets_valid;
  logic shift_bps_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Lane info alignment
  fd_carrier_front_info #(
      .METRIC_DELAY(T_METRIC),
      .FIRST_DELAY (T_ML1_IN - 1),
      .SECOND_DELAY(T_ML1 - T_ML1_IN - 1),
      .LAST_DELAY  (T_ML2 - T_ML1 - 1)
  ) u_info (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_slice_valid    (in_slice_valid),
      .in_step_2_valid   (valid[T_ML1_IN-1]),
      .in_step_3_valid   (valid[T_ML1-1]),
      .in_info           (in_info),
      .out_info_metric   (info_0_metric),
      .out_info_1        (info_1),
      .out_info_1_20     (info_1_20),
      .out_info_1_product(info_1_product),
      .out_info_2_41     (info_2_41),
      .out_info_2_product(info_2_product),
      .out_info_3        (info_3),
      .out_info_3_66     (info_3_66)
  );

  // Search count interval starts
  logic [LANES-1:0] start_1;
  logic [LANES-1:0] start_1_select;

  // Interval starts
  for (genvar lane = 0; lane < LANES; lane++) begin : g_start
    assign start_1[lane] = info_1[lane].start;
  end

  fd_carrier_delay #(
      .WIDTH (LANES),
      .CYCLES(T_SELECT - 1)
  ) u_delay_start (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (start_1),
      .out_data(start_1_select)
  );

  // Shapes of the window centres
  logic [LANES-1:0][WINDOW_N_W-1:0] window_n_0;
  logic [LANES-1:0] triangular_0;
  logic [LANES-1:0][WINDOW_N_W-1:0] window_n_1;
  logic [LANES-1:0] triangular_1;
  logic [LANES-1:0][WINDOW_N_W-1:0] window_n_2;
  logic [LANES-1:0] triangular_2;
  logic [LANES-1:0] bps_16_1;
  logic [LANES-1:0] bps_16_1_select;

  // Window shape per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_shape
    assign window_n_0[lane] = info_0_metric[lane].shape.window_n;
    assign triangular_0[lane] = info_0_metric[lane].shape.triangular;
    assign window_n_1[lane] = info_1_product[lane].shape.window_n;
    assign triangular_1[lane] = info_1_product[lane].shape.triangular;
    assign window_n_2[lane] = info_2_product[lane].shape.window_n;
    assign triangular_2[lane] = info_2_product[lane].shape.triangular;
    assign bps_16_1[lane] = info_1[lane].shape.bps_16;
  end

  fd_carrier_delay #(
      .WIDTH (LANES),
      .CYCLES(T_SEARCH - 1)
  ) u_delay_bps (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (bps_16_1),
      .out_data(bps_16_1_select)
  );

  // Both polarizations
  typedef logic [LANES-1:0][TEST_ANGLES-1:0][METRIC_SUM_W-1:0] metric_block_t;
  typedef logic [LANES-1:0][1:0][ML_SUM_W-1:0] ml_block_t;

  // Search and first offsets
  logic [1:0][LANES-1:0][PHASE_W-1:0] search_offset_q;
  logic [1:0][LANES-1:0][PHASE_W-1:0] first_offset;
  logic [1:0][LANES-1:0][PHASE_W-1:0] second_offset;
  logic [1:0] unwrap_valid;
  logic [1:0][POSITION_W-1:0] unwrap_position;
  offsets_t [LANES-1:0] offsets_2;
  offsets_t [LANES-1:0] offsets_3;
  offsets_t [LANES-1:0] offsets_3_66;

  for (genvar pol = 0; pol < 2; pol++) begin : g_pol
    // Phase search metrics
    metric_t [LANES-1:0][TEST_ANGLES-1:0] metric;
    level_pair_t [LANES-1:0][TEST_ANGLES-1:0] level;
    logic [LANES-1:0][TEST_ANGLES-1:0][METRIC_SUM_W-1:0] metric_in;
    logic [LANES-1:0][TEST_ANGLES-1:0][METRIC_SUM_W-1:0] metric_sum;
    /* verilator lint_off UNUSEDSIGNAL */
    // Windows and CORDICs on valid chain
    logic search_window_valid;
    logic first_window_valid;
    logic second_window_valid;
    logic [LANES-1:0] first_cordic_valid;
    logic [LANES-1:0] second_cordic_valid;
    logic [LANES-1:0][ML_SUM_W+1:0] first_magnitude;
    logic [LANES-1:0][ML_SUM_W+1:0] second_magnitude;
    /* verilator lint_on UNUSEDSIGNAL */

    // Valid copies of this polarization
    logic [GROUPS-1:0][T_LANE:1] lane_valid_replica_q;
    logic [GROUPS-1:0][T_LANE:0] lane_valid;
    logic [TEST_ANGLES-1:0] search_valid_replica_q;
    logic [TEST_ANGLES-1:0] level_valid_replica_q;
    logic [1:0] first_valid_replica_q;
    logic [1:0] second_valid_replica_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_valid_replica_q <= '0;
        search_valid_replica_q <= '0;
        level_valid_replica_q <= '0;
        first_valid_replica_q <= '0;
        second_valid_replica_q <= '0;
      end else begin
        for (int group = 0; group < GROUPS; group++) begin
          lane_valid_replica_q[group] <= {lane_valid_replica_q[group][T_LANE-1:1], in_valid};
        end
        search_valid_replica_q <= {TEST_ANGLES{valid[T_METRIC-1]}};
        level_valid_replica_q <= {TEST_ANGLES{valid[T_METRIC-1]}};
        first_valid_replica_q <= {2{valid[T_ML1_PRODUCT-1]}};
        second_valid_replica_q <= {2{valid[T_ML2_PRODUCT-1]}};
      end
    end

    for (genvar group = 0; group < GROUPS; group++) begin : g_group_valid
      assign lane_valid[group] = {lane_valid_replica_q[group], in_valid};
    end

    // Search metrics per lane
    for (genvar lane = 0; lane < LANES; lane++) begin : g_search
      fd_carrier_search_lane u_search (
          .clk        (clk),
          .stage_valid(lane_valid[lane/GROUP_LANES][T_METRIC-1:0]),
          .in_symbol  ((pol == 0) ? in_info[lane].symbol_x : in_info[lane].symbol_y),
          .in_format  (in_info[lane].grid),
          .out_metric (metric[lane]),
          .out_level  (level[lane])
      );

      for (genvar angle = 0; angle < TEST_ANGLES; angle++) begin : g_angle
        assign metric_in[lane][angle] = info_0_metric[lane].lock ?
            METRIC_SUM_W'(metric[lane][angle]) : '0;
      end
    end

    // Search windows
    fd_carrier_window #(
        .VALUES(TEST_ANGLES),
        .WIDTH (METRIC_SUM_W)
    ) u_search_window (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid     (search_valid_replica_q),
        .in_value     (metric_in),
        .in_window_n  (window_n_0),
        .in_triangular(triangular_0),
        .out_valid    (search_window_valid),
        .out_sum      (metric_sum)
    );

    // Angle levels in sum frame
    levels_t [LANES-1:0] level_flat;
    levels_t [LANES-1:0] level_1;
    levels_t [LANES-1:0] level_1_select;
    logic [LANES-1:0][TEST_ANGLE_W-1:0] angle;
    logic [LANES-1:0][TEST_ANGLE_W-1:0] angle_level;
    level_pair_t [LANES-1:0] best_level_q;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [TEST_ANGLES-1:0] level_shift_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    // Levels to sum frame, one shifter per angle
    for (genvar lane = 0; lane < LANES; lane++) begin : g_level
      assign level_flat[lane] = level[lane];
    end

    for (genvar item = 0; item < TEST_ANGLES; item++) begin : g_level_shift
      level_pair_t [LANES-1:0] angle_level_in;
      level_pair_t [LANES-1:0] angle_level_out;

      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
        assign angle_level_in[lane] = level_flat[lane][item];
        assign level_1[lane][item] = angle_level_out[lane];
      end

      fd_carrier_shift #(
          .WIDTH($bits(level_pair_t)),
          .SHIFT(HALO)
      ) u_shift_level (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (level_valid_replica_q[item]),
          .in_data  (angle_level_in),
          .out_valid(level_shift_valid[item]),
          .out_data (angle_level_out)
      );
    end

    fd_carrier_delay #(
        .WIDTH (LANES * LEVELS_W),
        .CYCLES(T_LEVEL - T_METRIC - 1)
    ) u_delay_levels (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_data (level_1),
        .out_data(level_1_select)
    );

    // Least sum and its levels
    for (genvar lane = 0; lane < LANES; lane++) begin : g_select
      fd_carrier_select u_select (
          .clk        (clk),
          .stage_valid(lane_valid[lane/GROUP_LANES][T_SELECT-1:T_SEARCH]),
          .in_sum     (metric_sum[lane]),
          .in_bps_16  (bps_16_1_select[lane]),
          .out_angle  (angle[lane])
      );

      // Best levels
      always_ff @(posedge clk) begin
        if (lane_valid[lane/GROUP_LANES][T_LEVEL]) begin
          best_level_q[lane] <= level_pair_t'(level_1_select[lane][angle_level[lane]]);
          search_offset_q[pol][lane] <= test_angle(angle_level[lane]);
        end
      end
    end

    // Best angle
    fd_carrier_delay #(
        .WIDTH (LANES * TEST_ANGLE_W),
        .CYCLES(T_LEVEL - T_SELECT)
    ) u_delay_angle (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_data (angle),
        .out_data(angle_level)
    );

    // Search offset quarter count
    logic [LANES-1:0][1:0] search_count;

    // Quarter count
    fd_carrier_search_count u_search_count (
        .clk        (clk),
        .rst_n      (rst_n),
        .stage_valid(valid[T_ML1_PRODUCT:T_SELECT]),
        .in_start   (start_1_select),
        .in_angle   (angle),
        .out_count  (search_count)
    );

    // First ML stage
    ml_product_t [LANES-1:0] first_product;
    logic [LANES-1:0][1:0][ML_SUM_W-1:0] first_in;
    logic [LANES-1:0][1:0][ML_SUM_W-1:0] first_sum;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_first
      fd_carrier_ml_product u_product (
          .clk        (clk),
          .stage_valid(lane_valid[lane/GROUP_LANES][T_ML1_PRODUCT-1:T_ML1_IN]),
          .in_symbol  ((pol == 0) ? info_1_20[lane].symbol_x : info_1_20[lane].symbol_y),
          .in_level   (best_level_q[lane]),
          .out_product(first_product[lane])
      );

      assign first_in[lane] = info_1_product[lane].lock ?
          quarter_turns(first_product[lane], search_count[lane]) : '0;

      // First stage angles
      fd_cordic #(
          .IN_W(ML_SUM_W)
      ) u_cordic (
          .clk          (clk),
          .rst_n        (rst_n),
          .in_valid     (lane_valid[lane/GROUP_LANES][T_ML1_SUM]),
          .in_x         (first_sum[lane][0]),
          .in_y         (first_sum[lane][1]),
          .out_valid    (first_cordic_valid[lane]),
          .out_phase    (first_offset[pol][lane]),
          .out_magnitude(first_magnitude[lane])
      );
    end

    // First stage windows
    fd_carrier_window #(
        .VALUES(2),
        .WIDTH (ML_SUM_W)
    ) u_first_window (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid     (first_valid_replica_q),
        .in_value     (first_in),
        .in_window_n  (window_n_1),
        .in_triangular(triangular_1),
        .out_valid    (first_window_valid),
        .out_sum      (first_sum)
    );

    // Second ML stage
    level_pair_t [LANES-1:0] second_level;
    ml_product_t [LANES-1:0] second_product;
    logic [LANES-1:0][1:0][ML_SUM_W-1:0] second_in;
    logic [LANES-1:0][1:0][ML_SUM_W-1:0] second_sum;
    cplx_t [LANES-1:0] second_symbol;
    cplx_t [LANES-1:0] second_symbol_in;

    // Symbols to second stage
    fd_carrier_delay #(
        .WIDTH (LANES * $bits(cplx_t)),
        .CYCLES(ML_DECIDE_LAT)
    ) u_delay_second_symbol (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_data (second_symbol_in),
        .out_data(second_symbol)
    );

    // Second ML stage
    for (genvar lane = 0; lane < LANES; lane++) begin : g_second
      assign second_symbol_in[lane] = (pol == 0) ? info_2_41[lane].symbol_x
                                                 : info_2_41[lane].symbol_y;

      fd_carrier_ml_decide u_decide (
          .clk        (clk),
          .stage_valid(lane_valid[lane/GROUP_LANES][T_ML2_LEVEL-1:T_ML1]),
          .in_symbol  (second_symbol_in[lane]),
          .in_offset  (first_offset[pol][lane]),
          .in_grid    (info_2_41[lane].grid),
          .out_level  (second_level[lane])
      );

      fd_carrier_ml_product u_product (
          .clk        (clk),
          .stage_valid(lane_valid[lane/GROUP_LANES][T_ML2_PRODUCT-1:T_ML2_LEVEL]),
          .in_symbol  (second_symbol[lane]),
          .in_level   (second_level[lane]),
          .out_product(second_product[lane])
      );

      assign second_in[lane][0] = info_2_product[lane].lock ?
          ML_SUM_W'(second_product[lane].re) : '0;
      assign second_in[lane][1] = info_2_product[lane].lock ?
          ML_SUM_W'(second_product[lane].im) : '0;

      // Second stage angles
      fd_cordic #(
          .IN_W(ML_SUM_W)
      ) u_cordic (
          .clk          (clk),
          .rst_n        (rst_n),
          .in_valid     (lane_valid[lane/GROUP_LANES][T_ML2_SUM]),
          .in_x         (second_sum[lane][0]),
          .in_y         (second_sum[lane][1]),
          .out_valid    (second_cordic_valid[lane]),
          .out_phase    (second_offset[pol][lane]),
          .out_magnitude(second_magnitude[lane])
      );
    end

    // Second stage windows
    fd_carrier_window #(
        .VALUES(2),
        .WIDTH (ML_SUM_W)
    ) u_second_window (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid     (second_valid_replica_q),
        .in_value     (second_in),
        .in_window_n  (window_n_2),
        .in_triangular(triangular_2),
        .out_valid    (second_window_valid),
        .out_sum      (second_sum)
    );
  end

  // Search and first-stage offsets in the last frame. The offset of a lane with
  // fewer than two stages is chosen on the way.
  offsets_t [LANES-1:0] offsets_1;
  offsets_t [LANES-1:0] offsets_2_41;
  offsets_t [LANES-1:0] offsets_2_early;
  logic [1:0][LANES-1:0][PHASE_W-1:0] unwrap_offset;

  // Offsets to last frame
  for (genvar lane = 0; lane < LANES; lane++) begin : g_offsets
    assign offsets_1[lane] = '{x: search_offset_q[0][lane], y: search_offset_q[1][lane]};
  end

  fd_carrier_shift #(
      .WIDTH($bits(offsets_t)),
      .SHIFT(HALO)
  ) u_shift_offsets_2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (offsets_2_valid_replica_q),
      .in_data  (offsets_1),
      .out_valid(shift_offsets_valid),
      .out_data (offsets_2)
  );

  fd_carrier_delay #(
      .WIDTH (LANES * $bits(offsets_t)),
      .CYCLES(T_ML1 - T_ML1_IN - 1)
  ) u_delay_offsets_2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (offsets_2),
      .out_data(offsets_2_41)
  );

  // Early second offsets
  for (genvar lane = 0; lane < LANES; lane++) begin : g_offsets_early
    assign offsets_2_early[lane] = (info_2_41[lane].shape.stages == 2'd0) ?
        offsets_2_41[lane] : '{x: first_offset[0][lane], y: first_offset[1][lane]};
  end

  fd_carrier_shift #(
      .WIDTH($bits(offsets_t)),
      .SHIFT(HALO)
  ) u_shift_offsets_3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (offsets_3_valid_replica_q),
      .in_data  (offsets_2_early),
      .out_valid(shift_bps_valid),
      .out_data (offsets_3)
  );

  fd_carrier_delay #(
      .WIDTH (LANES * $bits(offsets_t)),
      .CYCLES(T_ML2 - T_ML1 - 1)
  ) u_delay_offsets_3 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (offsets_3),
      .out_data(offsets_3_66)
  );

  // Offset of last stage
  for (genvar lane = 0; lane < LANES; lane++) begin : g_last_offset
    logic second;

    // Unwrap input offset
    assign second = info_3_66[lane].shape.stages[1];
    assign unwrap_offset[0][lane] = second ? second_offset[0][lane] : offsets_3_66[lane].x;
    assign unwrap_offset[1][lane] = second ? second_offset[1][lane] : offsets_3_66[lane].y;
  end

  // Header anchor angle
  localparam int T_ANCHOR = T_ML1 + 3 + CORDIC_LAT;

  logic [1:0][PHASE_W-1:0] anchor_angle_3;
  logic [LANES-1:0] anchor_lane;
  cplx_t [LANES-1:0] anchor_symbol_x;
  cplx_t [LANES-1:0] anchor_symbol_y;
  known_bits_t [LANES-1:0] anchor_known_x;
  known_bits_t [LANES-1:0] anchor_known_y;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_anchor_lane
    assign anchor_lane[lane] = info_3[lane].anchor;
    assign anchor_symbol_x[lane] = info_3[lane].symbol_x;
    assign anchor_symbol_y[lane] = info_3[lane].symbol_y;
    assign anchor_known_x[lane] = info_3[lane].known_x;
    assign anchor_known_y[lane] = info_3[lane].known_y;
  end

  fd_carrier_front_anchor #(
      .DELAY(T_ML2 - T_ANCHOR)
  ) u_anchor (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (valid[T_ML1+1]),
      .in_anchor  (anchor_lane),
      .in_symbol_x(anchor_symbol_x),
      .in_symbol_y(anchor_symbol_y),
      .in_known_x (anchor_known_x),
      .in_known_y (anchor_known_y),
      .out_angle  (anchor_angle_3)
  );

  // Quarter-turn unwrapping
  logic [LANES-1:0] reference_3;
  logic [LANES-1:0] start_3;
  logic [LANES-1:0] anchor_3;
  logic [LANES-1:0] unchecked_3;
  logic [LANES-1:0] half_3;
  logic [LANES-1:0] blind_3;
  logic [1:0][LANES-1:0][1:0] quarter_3;
  logic [1:0][LANES-1:0] turned_3;
  unwrap_lane_t [1:0][LANES-1:0] unwrap_lane;
  logic signed [ADVANCE_SUM_W-1:0] advance_low[2];
  logic signed [ADVANCE_SUM_W-1:0] advance_high[2];

  // Reference lanes. A reference interval after blind lanes starts like a lock interval.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_unwrap_lane
    assign reference_3[lane] = info_3_66[lane].ref_lane;
    assign start_3[lane] = info_3_66[lane].start || info_3_66[lane].restart;
    assign anchor_3[lane] = info_3_66[lane].anchor;
    assign unchecked_3[lane] = info_3_66[lane].unchecked;
    assign half_3[lane] = info_3_66[lane].half;
    assign blind_3[lane] = info_3_66[lane].blind && info_3_66[lane].lock;
    assign quarter_3[0][lane] = info_3_66[lane].quarter_x;
    assign quarter_3[1][lane] = info_3_66[lane].quarter_y;
    assign turned_3[0][lane] = info_3_66[lane].turned_x;
    assign turned_3[1][lane] = info_3_66[lane].turned_y;
  end

  // Unwrapping per polarization
  for (genvar pol = 0; pol < 2; pol++) begin : g_unwrap
    logic [LANES-1:0][PHASE_W-1:0] offset;
    logic [LANES-1:0][1:0] count;
    logic [LANES-1:0] correction;
    logic [LANES-1:0] slip;
    logic [LANES-1:0][1:0] turns;
    logic [LANES-1:0][POSITION_W-1:0] crossing;

    fd_carrier_unwrap u_unwrap (
        .clk             (clk),
        .rst_n           (rst_n),
        .in_valid        (valid[T_ML2]),
        .in_start        (start_3),
        .in_reference    (reference_3),
        .in_unchecked    (unchecked_3),
        .in_quarter      (quarter_3[pol]),
        .in_half         (half_3),
        .in_turned       (turned_3[pol]),
        .in_blind        (blind_3),
        .in_anchor       (anchor_3),
        .in_anchor_angle (anchor_angle_3[pol]),
        .in_offset       (unwrap_offset[pol]),
        .out_valid       (unwrap_valid[pol]),
        .out_position    (unwrap_position[pol]),
        .out_offset      (offset),
        .out_count       (count),
        .out_correction  (correction),
        .out_slip        (slip),
        .out_turns       (turns),
        .out_crossing    (crossing),
        .out_advance_low (advance_low[pol]),
        .out_advance_high(advance_high[pol])
    );

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign unwrap_lane[pol][lane] = '{
              offset: offset[lane],
              count: count[lane],
              correction: correction[lane],
              slip: slip[lane],
              turns: turns[lane],
              crossing: crossing[lane]
          };
    end
  end

  // Blind advances of both polarizations
  assign out_advance_low = (ADVANCE_SUM_W + 1)'(advance_low[0]) + (ADVANCE_SUM_W + 1)'(advance_low[1]);
  assign out_advance_high = (ADVANCE_SUM_W + 1)'(advance_high[0])
      + (ADVANCE_SUM_W + 1)'(advance_high[1]);

  // Output assignments
  assign out_valid = unwrap_valid[0];
  assign out_position = unwrap_position[0];
  assign out_lane_x = unwrap_lane[0];
  assign out_lane_y = unwrap_lane[1];

  /* verilator lint_off UNUSEDSIGNAL */
  // Second unwrapper in step
  logic unused_unwrap;
  assign unused_unwrap = unwrap_valid[1] ^ (^unwrap_position[1]) ^ (^valid[T_OUT]);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
