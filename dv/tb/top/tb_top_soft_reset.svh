// Soft resets whose write meets unit status in locked traffic, included in tb_top after the
// monitor tests

  import "DPI-C" function longint fd_top_dpi_event_cycle(input int kind, input int value);

  // Kinds of the model's control status queue
  localparam int WINDOW_HEADER = 5;
  localparam int WINDOW_LOCK = 6;
  localparam int WINDOW_STATUS = 0;
  localparam int WINDOW_IRQ_STATUS = 1;
  localparam int WINDOW_ACQ_STATUS = 2;
  localparam int WINDOW_FE_POWER = 3;
  localparam int ST_WINDOW_FRAME_LOCK = 3;
  localparam int IRQ_WINDOW_FRAME_LOCK = 2;
  localparam logic [11:0] WINDOW_REGISTERS[7] = '{
      12'h040,
      12'h044,
      12'h084,
      12'h300,
      12'h310,
      12'h318,
      12'h324
  };
  string window_name[7] = '{
      "STATUS",
      "IRQ_STATUS",
      "ACQ_STATUS",
      "FE_POWER",
      "TR_OVERFLOW_COUNT",
      "EQ_SINGULARITY_COUNT",
      "CPR_SLIP_COUNT"
  };

  // The model's registers in each cycle, taken once control's model has run the cycle before
  bit window_on;
  logic [31:0] window_history[longint];

  always @(negedge clk) begin
    #3ps;
    if (window_on && rst_n === 1'b1) begin
      int error;
      foreach (WINDOW_REGISTERS[i])
        window_history[cycle*8+i] = 32'(fd_top_dpi_read(int'(WINDOW_REGISTERS[i]), error));
    end
  end

  // Read compared with the model's register in the read's setup phase
  task automatic window_read(input int which, output logic [31:0] data);
    longint setup_cycle;
    apb_read(WINDOW_REGISTERS[which], data);
    setup_cycle = apb_last_access_cycle - 1;
    check(window_history.exists(setup_cycle * 8 + which), $sformatf(
          "model %s known in cycle %0d", window_name[which], setup_cycle));
    if (window_history.exists(setup_cycle * 8 + which))
      check(data == window_history[setup_cycle*8+which], $sformatf(
            "%s 0x%08x in cycle %0d, the model gives 0x%08x", window_name[which], data,
            setup_cycle, window_history[setup_cycle*8+which]));
  endtask

  // Rounds alternate between a frame synchronizer header in locked traffic, with pilot blocks in
  // the monitor's pipeline, and the locked event of the lock that follows a release. The write
  // has its access phase w at offset - 1 cycles from the cycle in which control sees the event,
  // so the event is kept for an offset of 0 or more. STATUS is read with its setup phase in
  // w + 1 or w + 2.
  task automatic soft_reset_window_test();
    logic [31:0] data;
    int rounds;
    bit reached;
    if (!$value$plusargs("window_rounds=%d", rounds)) rounds = 8;
    watchdog_limit = cycle + longint'(rounds + 4) * 6 * FRAME_LEN / LANES;
    window_on = 1'b1;
    pm_lock(12.0);
    for (int round = 0; round < rounds; round++) begin
      bit at_lock;
      int offset;
      int status_gap;
      longint due;
      longint target;
      longint release_cycle;
      at_lock = round % 2 == 1;
      offset = round / 2 - 1;
      status_gap = (round / 2) % 2;
      window_history.delete();
      if (round > 0 && !at_lock) begin
        wait_status_bit(ST_WINDOW_FRAME_LOCK, 1'b1, 2000, reached);
        check(reached, "frame lock again after the release");
        apb_idle(fd_cpr_lookahead_blocks() + 200);
      end
      apb_write(REG_IRQ_STATUS, 32'h1FFF);

      // The event, then the write placed around it
      due = -1;
      while (due < cycle + 4 && cycle < watchdog_limit) begin
        @(negedge clk);
        #4ps;
        due = fd_top_dpi_event_cycle(at_lock ? WINDOW_LOCK : WINDOW_HEADER, at_lock ? 1 : -1);
      end
      target = due - 1 + longint'(offset);
      repeat (int'(target - 1 - cycle)) @(negedge clk);
      apb_idle_percent = 0;
      apb_write(REG_CONTROL, 32'h1);
      adc_accepting = 1'b0;
      adc_run = 1'b0;
      check(apb_last_access_cycle == target, $sformatf(
            "soft reset in cycle %0d, planned for %0d", apb_last_access_cycle, target));
      $display("window: soft reset in cycle %0d, %s seen in cycle %0d, STATUS from cycle w + %0d",
               apb_last_access_cycle, at_lock ? "locked event" : "header", due, status_gap + 1);
      apb_idle(status_gap);
      window_read(WINDOW_STATUS, data);
      check(data[ST_WINDOW_FRAME_LOCK] == (status_gap == 0 && (!at_lock || offset >= 0)),
            $sformatf("STATUS.FRAME_LOCK in cycle w + %0d: 0x%08x", status_gap + 1, data));
      window_read(WINDOW_STATUS, data);
      check(!data[ST_WINDOW_FRAME_LOCK] && data[ST_SOFT_RESET], $sformatf(
            "STATUS in cycle w + %0d: 0x%08x", status_gap + 3, data));

      // Interrupts, counters and readbacks once the soft reset has settled
      apb_idle(40);
      for (int i = 0; i < 7; i++) window_read(i, data);
      window_read(WINDOW_IRQ_STATUS, data);
      if (at_lock)
        check(data[IRQ_WINDOW_FRAME_LOCK] == (offset >= 0), $sformatf(
              "FRAME_LOCK interrupt for a locked event seen %0d cycles after w: 0x%08x",
              1 - offset, data));
      check(fec_valid !== 1'b1, "no FEC word during the soft reset");

      // Release, a read whose setup phase is the next cycle, and the monitor's snapshot
      adc_queue.delete();
      adc_accept_cycle.delete();
      fd_top_dpi_datapath_reset();
      apb_write(REG_CONTROL, 32'h0);
      release_cycle = apb_last_access_cycle;
      window_read(WINDOW_STATUS, data);
      check(apb_last_access_cycle == release_cycle + 2, $sformatf(
            "read right after the release: access phase in cycle %0d, release in %0d",
            apb_last_access_cycle, release_cycle));
      window_read(WINDOW_FE_POWER, data);
      window_read(WINDOW_ACQ_STATUS, data);
      apb_idle_percent = 30;
      pm_snapshot(PM_SNAPSHOT);
      if (round + 1 < rounds) start_traffic();
    end
    window_on = 1'b0;
    apb_idle(40);
  endtask

  task automatic window_run(input string name, output bit known);
    known = 1'b1;
    case (name)
      "soft_reset_window": soft_reset_window_test();
      default: known = 1'b0;
    endcase
  endtask
