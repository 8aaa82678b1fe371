// Status readbacks in the first access after rst_n, included in tb_top

  // Readbacks whose reset value is 0 and which stay 0 without traffic. CDC_STATUS is left out,
  // because the compensator may report its bank ready within a few cycles of the release.
  localparam logic [11:0] READBACK_OFFSETS[9] = '{
      12'h300,
      12'h308,
      12'h30C,
      12'h310,
      12'h314,
      12'h318,
      12'h31C,
      12'h320,
      12'h324
  };

  // The first access after rst_n completes normally, so it already shows the reset value. The
  // setup phase starts 0 to 3 cycles after the pin rises, which covers the first cycle after
  // control's synchronized release.
  task automatic test_readbacks();
    logic [31:0] data;
    bit error;
    int wait_states;
    foreach (READBACK_OFFSETS[i]) begin
      for (int gap = 0; gap < 4; gap++) begin
        reset_slice(3);
        repeat (gap) @(negedge clk);
        apb_access(1'b0, READBACK_OFFSETS[i], 32'h0, 4'h0, data, error, wait_states);
        check(!error && data == 32'h0, $sformatf(
              "read of 0x%03x with its setup phase %0d cycles after rst_n: 0x%08x pslverr %0b",
              READBACK_OFFSETS[i],
              gap,
              data,
              error
              ));
      end
    end

    // Later reads, with no traffic since the reset
    apb_idle(20);
    foreach (READBACK_OFFSETS[i]) begin
      apb_read(READBACK_OFFSETS[i], data);
      check(data == 32'h0, $sformatf("0x%03x reads 0x%08x without traffic",
                                     READBACK_OFFSETS[i], data));
    end
  endtask
