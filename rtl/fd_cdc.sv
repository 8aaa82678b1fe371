// Chromatic dispersion compensator. Each polarization is filtered by overlap-save:
// the previous and the current block form an FFT_N-point frame, which goes
// through the forward FFT, a bin-by-bin multiply with one of two coefficient
// banks and the inverse FFT, and the second half of the result is the output
// block. The filtered bins feed the clock tone sums for timing recovery, and
// the forward bins at the band edge feed the dispersion scan.
module fd_cdc
  import fd_pkg::*;
  import fd_cdc_scan_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          fe_cdc_valid,
    input  sample_block_t fe_cdc_block,
    input  block_tag_t    fe_cdc_tag,
    input  cdc_cfg_t      ctrl_cdc_cfg,
    input  logic          ctrl_cdc_prepare,
    output logic          cdc_tr_valid,
    output sample_block_t cdc_tr_block,
    output block_tag_t    cdc_tr_tag,
    output tone_fb_t      cdc_tr_tone,
    output cdc_status_t   cdc_ctrl_status
);

  localparam int FFT_W = 16;
  localparam int INPUT_SHIFT = 3;
  localparam int OUTPUT_SHIFT = 3;
  localparam int STAGES = $clog2(FFT_N);
  localparam int FORWARD_LAT = 3 * STAGES - 4;
  localparam int FILTER_LAT = 2;
  localparam int UNIT_LAT = 2 * FORWARD_LAT + FILTER_LAT + 1;
  localparam int TAG_DEPTH = 64;
  localparam int TAG_ADDR_W = $clog2(TAG_DEPTH);
  localparam int ROWS = FFT_N / 4;

  // Table ends T[255] and T[0] of the sine table, which fd_trig returns at
  // quarter turns. They make the reset banks equal to the table for beta = 0.
  localparam logic signed [TRIG_W-1:0] TABLE_PEAK = 13'sd4095;
  localparam logic signed [TRIG_W-1:0] TABLE_FIRST = 13'sd13;
  localparam logic signed [TRIG_W-1:0] FLAT_RE[4] = '{
      TABLE_PEAK,
      TABLE_FIRST,
      -TABLE_PEAK,
      -TABLE_FIRST
  };
  localparam logic signed [TRIG_W-1:0] FLAT_IM[4] = '{
      TABLE_FIRST,
      -TABLE_PEAK,
      -TABLE_FIRST,
      TABLE_PEAK
  };

  // Size checks
  if (UNIT_LAT > TAG_DEPTH) begin : g_tag_depth_check
    $error("tag delay RAM is shallower than the unit latency");
  end

  if (UNIT_LAT > LAT_CDC) begin : g_latency_check
    $error("unit latency exceeds LAT_CDC");
  end

  // Frame and tag types
  typedef struct packed {
    logic signed [FFT_W-1:0] re;
    logic signed [FFT_W-1:0] im;
  } value_t;

  typedef value_t [FFT_N-1:0] frame_t;

  typedef struct packed {
    logic select;
    scan_flags_t scan;
    logic [SEQ_W-1:0] seq;
  } forward_tag_t;

  // Overlap frames
  frame_t frame_x;
  frame_t frame_y;

  fd_cdc_overlap #(
      .FFT_W      (FFT_W),
      .INPUT_SHIFT(INPUT_SHIFT)
  ) u_overlap_x (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (fe_cdc_valid),
      .in_samples(fe_cdc_block.x),
      .out_frame (frame_x)
  );

  fd_cdc_overlap #(
      .FFT_W      (FFT_W),
      .INPUT_SHIFT(INPUT_SHIFT)
  ) u_overlap_y (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (fe_cdc_valid),
      .in_samples(fe_cdc_block.y),
      .out_frame (frame_y)
  );

  // Bank toggled by marked block
  logic bank_active_q;
  logic input_select;

  assign input_select = bank_active_q ^ fe_cdc_tag.commit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_active_q <= 1'b0;
    end else if (fe_cdc_valid) begin
      bank_active_q <= input_select;
    end
  end

  // Tag delay lines
  logic [TAG_ADDR_W-1:0] cycle_q;
  forward_tag_t forward_tag;
  scan_flags_t scan_flags;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  fd_ram_1r1w #(
      .WIDTH($bits(forward_tag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_forward_tag_ram (
      .clk         (clk),
      .write_enable(fe_cdc_valid),
      .write_addr  (cycle_q),
      .write_data  ({input_select, scan_flags, fe_cdc_tag.seq}),
      .read_enable (1'b1),
      .read_addr   (cycle_q - TAG_ADDR_W'(FORWARD_LAT - 1)),
      .read_data   (forward_tag)
  );

  logic inverse_valid;

  fd_ram_1r1w #(
      .WIDTH($bits(block_tag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_output_tag_ram (
      .clk         (clk),
      .write_enable(fe_cdc_valid),
      .write_addr  (cycle_q),
      .write_data  (fe_cdc_tag),
      .read_enable (inverse_valid),
      .read_addr   (cycle_q - TAG_ADDR_W'(UNIT_LAT - 1)),
      .read_data   (cdc_tr_tag)
  );

  // Forward transforms
  logic   forward_valid;
  // Both transforms see the same valids, so only the X valid is used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic   forward_valid_y;
  /* verilator lint_on UNUSEDSIGNAL */
  frame_t forward_x;
  frame_t forward_y;

  fd_fft #(
      .FFT_SIZE(FFT_N),
      .INVERSE (1'b0),
      .SHIFT   (1),
      .DATA_W  (FFT_W)
  ) u_forward_x (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fe_cdc_valid),
      .in_data  (frame_x),
      .out_valid(forward_valid),
      .out_data (forward_x)
  );

  fd_fft #(
      .FFT_SIZE(FFT_N),
      .INVERSE (1'b0),
      .SHIFT   (1),
      .DATA_W  (FFT_W)
  ) u_forward_y (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fe_cdc_valid),
      .in_data  (frame_y),
      .out_valid(forward_valid_y),
      .out_data (forward_y)
  );

  // Filter valids
  logic [FILTER_LAT-1:0] filter_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_valid_q <= '0;
    end else begin
      filter_valid_q <= {filter_valid_q[FILTER_LAT-2:0], forward_valid};
    end
  end

  // Band-edge window for the scan
  // The scan keeps the products before the filter, which are those of a flat
  // table whatever bank is active.
  logic window_valid;
  scan_product_set_t [SCAN_BINS-1:0] window_products;

  assign window_valid = filter_valid_q[1];

  for (genvar bin = 0; bin < SCAN_BINS; bin++) begin : g_window
    fd_cdc_tone_bin #(
        .VALUE_W(FFT_W)
    ) u_window_bin (
        .clk   (clk),
        .load  ({filter_valid_q[0], forward_valid}),
        .x_low (forward_x[SCAN_FIRST_BIN+bin]),
        .x_high(forward_x[SCAN_FIRST_BIN+bin+FFT_N/2]),
        .y_low (forward_y[SCAN_FIRST_BIN+bin]),
        .y_high(forward_y[SCAN_FIRST_BIN+bin+FFT_N/2]),
        .xx    (window_products[bin].xx),
        .xy    (window_products[bin].xy),
        .yx    (window_products[bin].yx),
        .yy    (window_products[bin].yy)
    );
  end

  // Dispersion scan
  logic scan_started;
  logic scan_done;
  logic signed [SCAN_BETA_W-1:0] scan_beta;

  fd_cdc_scan #(
      .INPUT_LAT(FORWARD_LAT + 2)
  ) u_scan (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (fe_cdc_valid),
      .in_commit      (fe_cdc_tag.commit),
      .ctrl_cdc_cfg   (ctrl_cdc_cfg),
      .in_flags       (scan_flags),
      .forward_valid  (forward_valid),
      .forward_flags  (forward_tag.scan),
      .window_valid   (window_valid),
      .window_products(window_products),
      .scan_started   (scan_started),
      .scan_done      (scan_done),
      .scan_beta      (scan_beta)
  );

  // Coefficient generator
  logic [ROWS-1:0] write_row;
  logic write_bank;
  logic [3:0][2*TRIG_W-1:0] write_coeff;
  logic bank_ready;

  fd_cdc_coeff_gen #(
      .FFT_SIZE(FFT_N)
  ) u_coeff_gen (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_cdc_prepare(ctrl_cdc_prepare),
      .beta            (ctrl_cdc_cfg.beta),
      .target_bank     (~bank_active_q),
      .write_row       (write_row),
      .write_bank      (write_bank),
      .write_coeff     (write_coeff),
      .bank_ready      (bank_ready)
  );

  // Bin filter
  frame_t filtered_x;
  frame_t filtered_y;

  for (genvar bin = 0; bin < FFT_N; bin++) begin : g_bin
    fd_cdc_bin #(
        .DATA_W    (FFT_W),
        .COEFF_W   (TRIG_W),
        .COEFF_FRAC(TRIG_FRAC),
        .FLAT_RE   (FLAT_RE[bin%4]),
        .FLAT_IM   (FLAT_IM[bin%4])
    ) u_bin (
        .clk         (clk),
        .rst_n       (rst_n),
        .write_enable(write_row[bin/4]),
        .write_bank  (write_bank),
        .write_coeff (write_coeff[bin%4]),
        .select      (forward_tag.select),
        .load        ({filter_valid_q[0], forward_valid}),
        .x_in        (forward_x[bin]),
        .y_in        (forward_y[bin]),
        .x_out       (filtered_x[bin]),
        .y_out       (filtered_y[bin])
    );
  end

  // Clock tone
  logic [FILTER_LAT-1:0][SEQ_W-1:0] filter_seq_q;

  always_ff @(posedge clk) begin
    if (forward_valid) begin
      filter_seq_q[0] <= forward_tag.seq;
    end
    if (filter_valid_q[0]) begin
      filter_seq_q[1] <= filter_seq_q[0];
    end
  end

  fd_cdc_tone #(
      .FFT_SIZE(FFT_N),
      .VALUE_W (FFT_W)
  ) u_tone (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(filter_valid_q[FILTER_LAT-1]),
      .in_seq  (filter_seq_q[FILTER_LAT-1]),
      .x_bins  (filtered_x),
      .y_bins  (filtered_y),
      .tone    (cdc_tr_tone)
  );

  // Inverse transforms
  // The first half of each inverse result is the discarded overlap.
  /* verilator lint_off UNUSEDSIGNAL */
  logic   inverse_valid_y;
  frame_t inverse_x;
  frame_t inverse_y;
  /* verilator lint_on UNUSEDSIGNAL */

  fd_fft #(
      .FFT_SIZE(FFT_N),
      .INVERSE (1'b1),
      .SHIFT   (0),
      .DATA_W  (FFT_W)
  ) u_inverse_x (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (filter_valid_q[FILTER_LAT-1]),
      .in_data  (filtered_x),
      .out_valid(inverse_valid),
      .out_data (inverse_x)
  );

  fd_fft #(
      .FFT_SIZE(FFT_N),
      .INVERSE (1'b1),
      .SHIFT   (0),
      .DATA_W  (FFT_W)
  ) u_inverse_y (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (filter_valid_q[FILTER_LAT-1]),
      .in_data  (filtered_y),
      .out_valid(inverse_valid_y),
      .out_data (inverse_y)
  );

  // Output rounding
  logic output_valid_q;
  sample_block_t output_block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_valid_q <= 1'b0;
    end else begin
      output_valid_q <= inverse_valid;
    end
  end

  fd_cdc_output #(
      .FFT_W       (FFT_W),
      .OUTPUT_SHIFT(OUTPUT_SHIFT)
  ) u_output_x (
      .clk        (clk),
      .in_valid   (inverse_valid),
      .in_frame   (inverse_x[FFT_N-1:SPB]),
      .out_samples(output_block.x)
  );

  fd_cdc_output #(
      .FFT_W       (FFT_W),
      .OUTPUT_SHIFT(OUTPUT_SHIFT)
  ) u_output_y (
      .clk        (clk),
      .in_valid   (inverse_valid),
      .in_frame   (inverse_y[FFT_N-1:SPB]),
      .out_samples(output_block.y)
  );

  assign cdc_tr_valid = output_valid_q;
  assign cdc_tr_block = output_block;

  // Status outputs
  assign cdc_ctrl_status.bank_ready = bank_ready;
  assign cdc_ctrl_status.scan_started = scan_started;
  assign cdc_ctrl_status.scan_done = scan_done;
  assign cdc_ctrl_status.scan_beta = scan_beta;

endmodule
