// DP-64QAM end to end on the seeded channel, included in tb_top after tb_top_e2e.svh

  localparam logic [11:0] REG_E2E64_FRAME_CPR = 12'h250;
  // M = 1, N = 15, two ML stages, 16 test angles, rectangular window
  localparam logic [31:0] E2E64_FRAME_CPR = 32'h0000_12F1;
  localparam real E2E64_SNR_DB = 22.0;

  bit e2e64_active;
  bit e2e64_frame_open;
  int e2e64_frame_payload;
  int e2e64_frames_counted;
  int e2e64_frames_wrong;

  // Payload symbols between frame starts on the FEC port, counted only in this test and while
  // the checker runs
  always @(negedge clk) begin
    if (e2e64_active && e2e_monitor && rst_n === 1'b1 && fec_valid === 1'b1) begin
      int count;
      count = 0;
      while (count < LANES && fec_lane_mask[count]) count++;
      if (fec_frame_start) begin
        if (e2e64_frame_open) e2e64_close_frame(e2e64_frame_payload + int'(fec_start_lane));
        e2e64_frame_open = 1'b1;
        e2e64_frame_payload = count - int'(fec_start_lane);
      end else begin
        e2e64_frame_payload += count;
      end
    end
  end

  // One frame must give payload + pilots + header = FRAME_LEN symbols per polarization
  function automatic void e2e64_close_frame(input int payload);
    int pilots;
    pilots = 0;
    for (int index = HEADER_LEN; index < FRAME_LEN; index++)
      if ((index - HEADER_LEN) % E2E_SPACING == 0) pilots++;
    e2e64_frames_counted++;
    if (payload + pilots + HEADER_LEN != FRAME_LEN) begin
      e2e64_frames_wrong++;
      check(1'b0, $sformatf("frame of %0d payload symbols, %0d pilots and %0d header symbols",
                            payload, pilots, HEADER_LEN));
    end
  endfunction

  // The acquisition and the checks of e2e_tracking, with the 64QAM carrier settings of the
  // accuracy targets committed together with the format
  task automatic e2e64_qam64();
    int frames;
    e2e64_active = 1'b1;
    e2e64_frame_open = 1'b0;
    e2e64_frames_counted = 0;
    e2e64_frames_wrong = 0;
    if (!$value$plusargs("frames=%d", frames)) frames = 3;
    apb_write(REG_E2E64_FRAME_CPR, E2E64_FRAME_CPR);
    e2e_tracking(2, E2E64_SNR_DB);
    $display("e2e: %0d frames counted on the FEC port, %0d with the wrong number of symbols",
             e2e64_frames_counted, e2e64_frames_wrong);
    check(e2e64_frames_counted >= frames - 1,
          $sformatf("symbol accounting over %0d whole frames", e2e64_frames_counted));
  endtask

  task automatic e2e64_run(input string name, output bit known);
    known = 1'b1;
    case (name)
      "e2e_64qam": e2e64_qam64();
      default: known = 1'b0;
    endcase
  endtask
