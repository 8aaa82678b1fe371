// Tap centering through the slice on the seeded channel, included in tb_top after tb_top_e2e.svh

  localparam real CENTRE_SNR_DB = 12.0;
  localparam real CENTRE_DGD = 1.0;
  localparam real CENTRE_PPM = 20.0;
  localparam int CENTRE_BETA = 4000000;
  localparam real CENTRE_FREQUENCY = 0.002;
  localparam int CENTRE_SHIFT = -3;
  localparam int CENTRE_UNITS = 32;
  localparam int CENTRE_QUARTER = 8;
  localparam logic [31:0] CENTRE_TR_ACQUIRE = 32'h0000_0005;
  localparam logic [31:0] CENTRE_TR_TRACK = 32'h0000_0007;
  localparam logic [31:0] CENTRE_EQ_CMA = 32'h0000_0060;
  localparam logic [31:0] CENTRE_EQ_DD = 32'h0000_0062;

  // Centering steps on the timing output: index 0 counts +1 (a repeat), 1 counts −1 (a removal)
  bit centre_count_on;
  int centre_steps[2];

  always @(negedge clk) begin
    if (centre_count_on && rst_n === 1'b1 && dut.tr_eq_valid === 1'b1) begin
      if (dut.tr_eq_centre.step == 2'sd1) centre_steps[0]++;
      if (dut.tr_eq_centre.step == -2'sd1) centre_steps[1]++;
    end
  end

  function automatic int centre_offset(input logic [31:0] data);
    return int'($signed(data));
  endfunction

  // Both rows move by whole symbols (positive is later): exchange, shift the Y row, exchange
  // back, shift the Y row
  task automatic centre_move_taps(input int symbols);
    for (int pass = 0; pass < 2; pass++) begin
      apb_write(REG_E2E_EQ_COMMAND, 32'h2);
      e2e_commit();
      apb_idle(100);
      apb_write(REG_E2E_EQ_COMMAND, {24'h0, 4'(symbols), 4'h0});
      e2e_commit();
      apb_idle(100);
    end
  endtask

  // QPSK at 12 dB with dispersion, a frequency offset, laser linewidth, a rotation, one symbol of
  // DGD and 20 ppm
  function automatic void centre_channel();
    int start_symbol;
    start_symbol = int'($urandom_range(FRAME_LEN - 1));
    $display("centre: channel seed %0d, first symbol %0d", seed, start_symbol);
    fd_channel_defaults();
    fd_channel_set_format(0);
    fd_channel_set_spacing(E2E_SPACING);
    fd_channel_set_start_symbol(start_symbol);
    fd_channel_set_snr_db(CENTRE_SNR_DB);
    fd_channel_set_clock_ppm(CENTRE_PPM);
    fd_channel_set_cd_beta(real'(CENTRE_BETA));
    fd_channel_set_freq_offset(CENTRE_FREQUENCY);
    fd_channel_set_linewidth(1.0e-5, 1.0e-5);
    fd_channel_set_jones(0.4, 0.3, 0.0);
    fd_channel_set_dgd(CENTRE_DGD, 0.0);
    fd_channel_set_idle_ppm(400.0);
    void'(fd_channel_init(LANES, seed));
  endfunction

  // Software-stepped acquisition as in e2e_acquire, with the taps moved by shift symbols right
  // after the first commit and centering on from the start when from_reset is set
  task automatic centre_acquire(input int shift, input bit from_reset, output bit locked);
    int corrections;
    logic [31:0] data;
    apb_write(REG_CDC_BETA, CENTRE_BETA);
    apb_write(REG_E2E_FOE_FREQ_BASE, 32'(longint'(CENTRE_FREQUENCY * 4294967296.0)));
    apb_write(REG_E2E_EQ_CONTROL, CENTRE_EQ_CMA);
    apb_write(REG_E2E_TR_CONTROL, from_reset ? CENTRE_TR_ACQUIRE : E2E_TR_ACQUIRE);
    apb_write(REG_E2E_FRAME_FORMAT, {16'h0, 8'(E2E_SPACING), 8'h0});
    e2e_commit();
    if (shift != 0) begin
      centre_move_taps(shift);
      apb_read(REG_E2E_EQ_CENTROID, data);
      $display("centre: taps moved by %0d symbols, offset %0d", shift, centre_offset(data));
    end
    e2e_wait_lock(12, locked, corrections);
    check(locked, "frame lock after CMA");
    if (!locked) return;
    apb_write(REG_E2E_EQ_CONTROL, CENTRE_EQ_DD);
    apb_write(REG_E2E_TR_CONTROL, from_reset ? CENTRE_TR_TRACK : E2E_TR_TRACK);
    e2e_commit();
    apb_idle(2 * FRAME_LEN / LANES);
    e2e_show_state("tracking");
  endtask

  // Tracking with the FEC checker. With shift set the taps start that many symbols off centre and
  // centering is enabled once the checker runs, so every step lands in checked traffic. Steps of
  // the sign that brings them back are the only steps, and the offset must end within a quarter
  // symbol of its best placement. The offset is the midpoint of the two rows' main lobes, and with
  // one symbol of DGD the rows sit a symbol apart, so the best whole-symbol placement leaves the
  // midpoint half a symbol off the centre tap. Taps moved early must take exactly |shift| steps.
  // Taps moved late meet the acquisition's Y-row shift at the last taps, where the X row moves
  // a symbol earlier instead, so they may take one step fewer. Their count must bring the offset
  // read before the checked frames within a quarter symbol of a best placement, at 32 a step.
  // From reset the taps start centred, centering runs through acquisition, and no step may come
  // while the checker runs.
  task automatic centre_tracking(input int shift, input bit from_reset);
    int frames;
    int expected_up;
    int expected_down;
    int worst;
    int placement;
    int offset;
    int start_offset;
    int landing;
    real bound;
    bit locked;
    logic [31:0] data;
    if (!$value$plusargs("frames=%d", frames)) frames = 3;
    centre_channel();
    watchdog_limit = cycle + longint'(frames + 24) * FRAME_LEN / LANES * 2;
    e2e_start();
    centre_acquire(shift, from_reset, locked);
    if (!locked) return;

    apb_read(REG_E2E_EQ_CENTROID, data);
    offset = centre_offset(data);
    $display("centre: offset %0d before the checked frames", offset);
    start_offset = offset;
    if (shift != 0)
      check(offset * shift > (shift * shift * CENTRE_UNITS) / 2, $sformatf(
            "the taps sit about %0d symbols off centre (offset %0d)", shift, offset));

    fd_fec_check_init(LANES);
    apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    centre_steps = '{0, 0};
    centre_count_on = 1'b1;
    e2e_monitor = 1'b1;
    if (!from_reset) begin
      apb_write(REG_E2E_TR_CONTROL, CENTRE_TR_TRACK);
      e2e_commit();
    end

    // The steps are 512 blocks apart, so every one has landed after two frames at LANES = 16
    worst = 0;
    placement = int'(CENTRE_DGD * real'(CENTRE_UNITS) / 2.0);
    for (int part = 0; part < 4 * (frames + 1); part++) begin
      apb_idle(FRAME_LEN / LANES / 4);
      apb_read(REG_E2E_EQ_CENTROID, data);
      offset = centre_offset(data);
      $display("centre: cycle %0d, offset %0d, steps +1 %0d, -1 %0d", cycle, offset, centre_steps[0],
               centre_steps[1]);
      offset = (offset < 0 ? -offset : offset) - placement;
      if (part >= 4 * (frames - 1)) worst = offset < 0 ? (-offset > worst ? -offset : worst) :
          (offset > worst ? offset : worst);
    end
    e2e_monitor = 1'b0;
    centre_count_on = 1'b0;
    fd_fec_check_report();
    e2e_show_state("end of the run");

    expected_up = shift < 0 ? -shift : 0;
    expected_down = shift > 0 ? shift : 0;
    if (shift > 0) begin
      landing = start_offset - CENTRE_UNITS * centre_steps[1];
      landing = (landing < 0 ? -landing : landing) - placement;
      check(centre_steps[0] == 0 && centre_steps[1] >= shift - 1 && centre_steps[1] <= shift &&
            (landing < 0 ? -landing : landing) <= CENTRE_QUARTER, $sformatf(
            "centering steps: %0d of +1 and %0d of -1 from offset %0d, expected none and %0d or %0d",
            centre_steps[0], centre_steps[1], start_offset, shift - 1, shift));
    end else begin
      check(centre_steps[0] == expected_up && centre_steps[1] == expected_down, $sformatf(
            "centering steps: %0d of +1 and %0d of -1, expected %0d and %0d", centre_steps[0],
            centre_steps[1], expected_up, expected_down));
    end
    check(worst <= CENTRE_QUARTER, $sformatf(
          "lobe midpoint within a quarter symbol of %0d over the last two frames (worst %0d)",
          placement, worst));
    bound = fd_channel_theory_ber(0, CENTRE_SNR_DB - 1.0);
    check(fd_fec_check_count(FEC_SYNCS) == 1, "FEC checker found the transmitted frames once");
    check(fd_fec_check_count(FEC_ACCOUNTING_ERRORS) == 0, "symbol accounting");
    check(fd_fec_check_errors() == 0, "FEC word format");
    check(fd_fec_check_count(FEC_FLUSHES) == 0, "no flush");
    check(fd_fec_check_count(FEC_FRAMES_DAMAGED) == 0, "no damaged frame");
    check(fd_fec_check_count(FEC_FRAMES_CLEAN) >= longint'(frames), $sformatf(
          "%0d clean frames checked", fd_fec_check_count(FEC_FRAMES_CLEAN)));
    check(fd_fec_check_ber(0) <= bound && fd_fec_check_ber(1) <= bound, $sformatf(
          "BER X %.3e Y %.3e within bound %.3e", fd_fec_check_ber(0), fd_fec_check_ber(1), bound));
    apb_read(REG_IRQ_STATUS, data);
    check(!data[E2E_IRQ_FRAME_UNLOCK], "frame lock never lost");
    check(!data[E2E_IRQ_TR_OVERFLOW], "no repacker overflow");
    apb_read(REG_STATUS, data);
    check(data[E2E_STATUS_FRAME_LOCK], "frame lock held");
    e2e_active = 1'b0;
  endtask

  task automatic centering_run(input string name, output bit known);
    known = 1'b1;
    case (name)
      "centre_early": centre_tracking(CENTRE_SHIFT, 1'b0);
      "centre_late": centre_tracking(-CENTRE_SHIFT, 1'b0);
      "centre_reset": centre_tracking(0, 1'b1);
      default: known = 1'b0;
    endcase
  endtask
