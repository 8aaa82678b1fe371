// Slice testbench: APB and ADC drivers, FEC monitor and every unit boundary
// compared with the chained reference model. Tests are chosen by +test=NAME.
module tb_top;
  import fd_pkg::*;

  localparam int WIDE = $bits(sample_block_t) + $bits(centre_shift_t) + 64;
  localparam int CLOCK_HALF_PS = 1500;

  // Boundaries of the chained model
  localparam int B_FE = 0;
  localparam int B_CDC = 1;
  localparam int B_TONE = 2;
  localparam int B_TR = 3;
  localparam int B_EQ = 4;
  localparam int B_CENTROID = 5;
  localparam int B_FOE = 6;
  localparam int B_FS = 7;
  localparam int B_CPR = 8;
  localparam int B_ERROR = 9;
  localparam int B_FREQ = 10;
  localparam int B_FEC = 11;
  localparam int BOUNDARIES = 12;

  // Register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_LANES = 12'h004;
  localparam logic [11:0] REG_CONTROL = 12'h008;
  localparam logic [11:0] REG_COMMIT = 12'h00C;
  localparam logic [11:0] REG_STATUS = 12'h040;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h044;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h048;
  localparam logic [11:0] REG_LOS_THRESHOLD = 12'h04C;
  localparam logic [11:0] REG_LOS_COUNT = 12'h050;
  localparam logic [11:0] REG_ACQ_CONTROL = 12'h080;
  localparam logic [11:0] REG_FE_CONTROL = 12'h100;
  localparam logic [11:0] REG_CDC_BETA = 12'h140;
  localparam logic [11:0] REG_TR_GAIN = 12'h184;
  localparam logic [11:0] REG_EQ_MU = 12'h1C4;
  localparam logic [11:0] REG_FRAME_DEMAP = 12'h254;
  localparam logic [11:0] REG_FE_POWER = 12'h300;
  localparam logic [11:0] REG_FS_STATUS = 12'h320;

  // Status and interrupt bits
  localparam int ST_BUSY = 0;
  localparam int ST_PENDING = 1;
  localparam int ST_LOS = 2;
  localparam int ST_SOFT_RESET = 4;
  localparam int IRQ_LOS_SET = 0;
  localparam int IRQ_LOS_CLEAR = 1;
  localparam int IRQ_COMMIT_DONE = 6;

  localparam int ACCESS_RW = 0;
  localparam int ACCESS_RO = 1;
  localparam int ACCESS_W1C = 2;
  localparam int ACCESS_WO = 3;

  // Model imports
  import "DPI-C" function int fd_top_dpi_init(input int lanes);
  import "DPI-C" function int fd_top_dpi_errors();
  import "DPI-C" function int fd_top_dpi_width(input int boundary);
  import "DPI-C" function void fd_top_dpi_ctrl_reset();
  import "DPI-C" function void fd_top_dpi_datapath_reset();
  import "DPI-C" function void fd_top_dpi_commit_copy(input int automatic_commit);
  import "DPI-C" function void fd_top_dpi_commit_done();
  import "DPI-C" function int fd_top_dpi_read(
    input  int address,
    output int error
  );
  import "DPI-C" function int fd_top_dpi_write(
    input int address,
    input int data,
    input int strobe
  );
  import "DPI-C" function int fd_top_dpi_reg_count();
  import "DPI-C" function void fd_top_dpi_reg_info(
    input  int index,
    output int offset,
    output int access,
    output int reset_value,
    output int mask,
    output int shadowed
  );
  import "DPI-C" function void fd_top_dpi_set_status(input int status);
  import "DPI-C" function int fd_top_dpi_irq_status();
  import "DPI-C" function int fd_top_dpi_los();
  import "DPI-C" function int fd_top_dpi_los_block(input int power);
  import "DPI-C" function int fd_top_dpi_los_idle();
  import "DPI-C" function void fd_top_dpi_adc_block(
    input bit [$bits(adc_vec_t)-1:0] xi,
    input bit [$bits(adc_vec_t)-1:0] xq,
    input bit [$bits(adc_vec_t)-1:0] yi,
    input bit [$bits(adc_vec_t)-1:0] yq,
    input int commit
  );
  import "DPI-C" function void fd_top_dpi_timing_cycle(input int valid);
  import "DPI-C" function int fd_top_dpi_compare(
    input int boundary,
    input bit [WIDE-1:0] value
  );
  import "DPI-C" function int fd_top_dpi_pending(input int boundary);
  import "DPI-C" function longint fd_top_dpi_compared(input int boundary);
  import "DPI-C" function void fd_top_dpi_cycle_mode(input int on);
  import "DPI-C" function void fd_top_dpi_now(input longint now);
  import "DPI-C" function void fd_top_dpi_access(input longint now);
  import "DPI-C" function void fd_top_dpi_ctrl_start(input longint first_cycle);
  import "DPI-C" function int fd_top_dpi_marked(input longint accept_cycle);

  // Channel generator and FEC checker
  import "DPI-C" function void fd_channel_defaults();
  import "DPI-C" function int fd_channel_init(
    input int lanes,
    input int seed
  );
  import "DPI-C" function int fd_channel_next_block(
    output int xi[SPB],
    output int xq[SPB],
    output int yi[SPB],
    output int yq[SPB]
  );
  import "DPI-C" function longint fd_channel_tx_symbols();
  import "DPI-C" function void fd_fec_check_init(input int lanes);
  import "DPI-C" function int fd_fec_check_word(
    input int valid,
    input bit [$bits(llr_block_t)-1:0] llr,
    input bit [LANES-1:0] lane_mask,
    input int frame_start,
    input int start_lane,
    input int damaged
  );
  import "DPI-C" function int fd_fec_check_errors();
  import "DPI-C" function void fd_fec_check_report();

  // DUT ports
  logic clk;
  logic rst_n;
  logic adc_valid;
  adc_vec_t adc_xi;
  adc_vec_t adc_xq;
  adc_vec_t adc_yi;
  adc_vec_t adc_yq;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;
  logic fec_valid;
  llr_block_t fec_llr;
  logic [LANES-1:0] fec_lane_mask;
  logic fec_frame_start;
  logic [LANE_W-1:0] fec_start_lane;
  logic fec_damaged;
  logic irq;

  fd_slice dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .adc_xi(adc_xi),
      .adc_xq(adc_xq),
      .adc_yi(adc_yi),
      .adc_yq(adc_yq),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr),
      .fec_valid(fec_valid),
      .fec_llr(fec_llr),
      .fec_lane_mask(fec_lane_mask),
      .fec_frame_start(fec_frame_start),
      .fec_start_lane(fec_start_lane),
      .fec_damaged(fec_damaged),
      .irq(irq)
  );

  // Check counters
  int passed;
  int failed;
  string test_name;
  int seed;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
      stop_on_failure();
    end
  endfunction

  // The deliberate test bug runner passes +stop_on_fail, because one failed
  // check kills a mutant and the rest of the run would only cost time
  function automatic void stop_on_failure();
    if ($test$plusargs("stop_on_fail")) begin
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "stopped at the first failed check");
    end
  endfunction

  // Clock, cycle count and watchdog
  longint cycle;
  longint watchdog_limit;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PS * 1ps) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("watchdog: test %s ran past %0d cycles", test_name, watchdog_limit);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // APB driver --------------------------------------------------------------
  // Every access starts at a falling edge, so the setup phase is the cycle that follows.

  int apb_idle_percent;
  longint apb_last_access_cycle;
  bit apb_check_reads;

  task automatic apb_access(input bit write, input logic [11:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output bit error, output int wait_states);
    int limit;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = address;
    apb_pwdata = write ? data : $urandom;
    apb_pstrb = write ? strobe : 4'h0;
    apb_pprot = 3'($urandom);
    @(negedge clk);
    apb_penable = 1'b1;
    wait_states = 0;
    limit = 0;
    while (apb_pready !== 1'b1) begin
      @(negedge clk);
      wait_states++;
      limit++;
      if (limit > 64) begin
        check(1'b0, $sformatf("APB access to 0x%03x never completes", address));
        break;
      end
    end
    apb_last_access_cycle = cycle;
    fd_top_dpi_access(cycle);
    read_data = apb_prdata;
    error = apb_pslverr;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
  endtask

  // Random idle cycles between accesses, after the model has seen the access
  task automatic apb_gap();
    if (int'($urandom_range(99)) < apb_idle_percent) begin
      repeat (int'($urandom_range(3, 1))) @(negedge clk);
    end
  endtask

  // Write checked against the control model's pslverr
  task automatic apb_write(input logic [11:0] address, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF);
    logic [31:0] unused_data;
    bit error;
    int wait_states;
    int expected_error;
    apb_access(1'b1, address, data, strobe, unused_data, error, wait_states);
    expected_error = fd_top_dpi_write(int'(address), int'(data), int'(strobe));
    check(error == expected_error[0], $sformatf(
          "write 0x%03x data 0x%08x strobe %b: pslverr %0b, expected %0b",
          address,
          data,
          strobe,
          error,
          expected_error[0]
          ));
    check(wait_states == 0, $sformatf("write 0x%03x: %0d wait states", address, wait_states));
    apb_gap();
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    bit error;
    int wait_states;
    int expected_error;
    apb_access(1'b0, address, 32'h0, 4'h0, data, error, wait_states);
    void'(fd_top_dpi_read(int'(address), expected_error));
    check(error == expected_error[0], $sformatf(
          "read 0x%03x: pslverr %0b, expected %0b", address, error, expected_error[0]));
    check(wait_states == 0, $sformatf("read 0x%03x: %0d wait states", address, wait_states));
    apb_gap();
  endtask

  // Read of a register whose value the control model holds
  task automatic apb_read_check(input logic [11:0] address);
    logic [31:0] data;
    int expected;
    int expected_error;
    apb_read(address, data);
    expected = fd_top_dpi_read(int'(address), expected_error);
    check(data == expected, $sformatf(
          "read 0x%03x: 0x%08x, expected 0x%08x", address, data, expected));
  endtask

  task automatic apb_idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // ADC driver --------------------------------------------------------------

  typedef struct {
    adc_vec_t xi;
    adc_vec_t xq;
    adc_vec_t yi;
    adc_vec_t yq;
  } adc_block_t;

  localparam int STIM_RANDOM = 0;
  localparam int STIM_WEAK = 1;
  localparam int STIM_FRAMES = 2;
  localparam int STIM_CHANNEL = 3;

  bit adc_run;
  bit adc_accepting;
  int adc_stimulus;
  int adc_idle_ppm;
  int adc_burst_max;
  int adc_amplitude;
  adc_block_t adc_queue[$];
  longint adc_blocks_driven;
  longint adc_accept_cycle[$];

  // Frame stimulus state: symbol count and the previous symbol per component
  longint frame_symbol;
  int previous_symbol[4];

  function automatic int prbs_bit_at(input int seed_value, input int index);
    logic [14:0] state;
    int bit_out;
    state   = 15'(seed_value);
    bit_out = 0;
    for (int i = 0; i <= index; i++) begin
      bit_out = {31'b0, state[14] ^ state[13]};
      state   = {state[13:0], 1'(bit_out)};
    end
    return bit_out;
  endfunction

  // Known header and pilot bits of one frame per polarization, computed once
  bit known_bits  [2][2*FRAME_LEN];
  bit known_ready;

  function automatic void known_prepare();
    logic [14:0] state;
    int bit_out;
    for (int pol = 0; pol < 2; pol++) begin
      state = pol == 0 ? SEED_X_DEFAULT : SEED_Y_DEFAULT;
      for (int i = 0; i < 2 * FRAME_LEN; i++) begin
        bit_out = {31'b0, state[14] ^ state[13]};
        state = {state[13:0], 1'(bit_out)};
        known_bits[pol][i] = 1'(bit_out);
      end
    end
    known_ready = 1'b1;
  endfunction

  // Component c (XI, XQ, YI, YQ) of the next symbol in the default frame layout
  function automatic int frame_component(input longint symbol, input int component);
    int index;
    int pol;
    bit known;
    bit value;
    index = int'(symbol % longint'(FRAME_LEN));
    pol   = component / 2;
    known = index < HEADER_LEN || ((index - HEADER_LEN) % 32) == 0;
    value = known ? known_bits[pol][2*index+(component%2)] : 1'($urandom);
    return value ? -adc_amplitude : adc_amplitude;
  endfunction

  function automatic adc_t noisy(input int value);
    int sample;
    sample = value + int'($urandom_range(4)) - 2;
    if (sample > 127) sample = 127;
    if (sample < -128) sample = -128;
    return adc_t'(sample);
  endfunction

  function automatic adc_block_t make_block();
    adc_block_t block;
    int symbol_value[4];
    for (int k = 0; k < LANES; k++) begin
      for (int c = 0; c < 4; c++) begin
        case (adc_stimulus)
          STIM_WEAK: symbol_value[c] = 0;
          STIM_FRAMES: symbol_value[c] = frame_component(frame_symbol, c);
          default: symbol_value[c] = int'($urandom_range(2 * adc_amplitude)) - adc_amplitude;
        endcase
      end
      for (int c = 0; c < 4; c++) begin
        adc_t first;
        adc_t second;
        first = adc_stimulus == STIM_WEAK ? adc_t'(0) :
            noisy((previous_symbol[c] + symbol_value[c]) / 2);
        second = adc_stimulus == STIM_WEAK ? adc_t'(0) : noisy(symbol_value[c]);
        case (c)
          0: begin
            block.xi[2*k]   = first;
            block.xi[2*k+1] = second;
          end
          1: begin
            block.xq[2*k]   = first;
            block.xq[2*k+1] = second;
          end
          2: begin
            block.yi[2*k]   = first;
            block.yi[2*k+1] = second;
          end
          default: begin
            block.yq[2*k]   = first;
            block.yq[2*k+1] = second;
          end
        endcase
        previous_symbol[c] = symbol_value[c];
      end
      frame_symbol++;
    end
    return block;
  endfunction

  int adc_burst_left;

  int channel_xi[SPB];
  int channel_xq[SPB];
  int channel_yi[SPB];
  int channel_yq[SPB];

  always @(negedge clk) begin
    bit idle;
    idle = 1'b1;
    if (adc_run && adc_stimulus == STIM_CHANNEL) begin
      // The channel generator gives its own idle pattern
      if (fd_channel_next_block(channel_xi, channel_xq, channel_yi, channel_yq) != 0) begin
        adc_block_t block;
        for (int i = 0; i < SPB; i++) begin
          block.xi[i] = adc_t'(channel_xi[i]);
          block.xq[i] = adc_t'(channel_xq[i]);
          block.yi[i] = adc_t'(channel_yi[i]);
          block.yq[i] = adc_t'(channel_yq[i]);
        end
        adc_valid = 1'b1;
        adc_xi = block.xi;
        adc_xq = block.xq;
        adc_yi = block.yi;
        adc_yq = block.yq;
        adc_blocks_driven++;
        if (adc_accepting) begin
          adc_queue.push_back(block);
          adc_accept_cycle.push_back(cycle);
        end
      end else begin
        adc_valid = 1'b0;
      end
    end else if (adc_run) begin
      if (adc_burst_left > 0) begin
        adc_burst_left--;
      end else if (int'($urandom_range(999999)) < adc_idle_ppm) begin
        adc_burst_left = int'($urandom_range(adc_burst_max, 1)) - 1;
      end else begin
        idle = 1'b0;
      end
    end
    if (adc_stimulus == STIM_CHANNEL && adc_run) begin
    end else if (idle) begin
      adc_valid = 1'b0;
      adc_xi = adc_vec_t'($urandom);
    end else begin
      adc_block_t block;
      block = make_block();
      adc_valid = 1'b1;
      adc_xi = block.xi;
      adc_xq = block.xq;
      adc_yi = block.yi;
      adc_yq = block.yq;
      adc_blocks_driven++;
      if (adc_accepting) begin
        adc_queue.push_back(block);
        adc_accept_cycle.push_back(cycle);
      end
    end
  end

  // Boundary monitors ---------------------------------------------------------

  bit model_on;
  bit ctrl_cycle_on;
  int first_mismatch;
  longint first_mismatch_cycle;
  int boundary_failures[BOUNDARIES];
  longint markers_at_fe;
  longint marker_accept_cycle;
  longint marked_cpr_cycle;

  string boundary_name[BOUNDARIES] = '{
      "fe_cdc",
      "cdc_tr",
      "cdc_tr_tone",
      "tr_eq",
      "eq_foe",
      "eq_tr_centroid",
      "foe_fs",
      "fs_cpr",
      "cpr_dm",
      "cpr_eq_error",
      "cpr_foe_freq",
      "fec"
  };

  function automatic void compare(input int boundary, input bit [WIDE-1:0] value);
    int result;
    result = fd_top_dpi_compare(boundary, value);
    if (result == 0) begin
      passed++;
      return;
    end
    failed++;
    boundary_failures[boundary]++;
    if (first_mismatch < 0) begin
      first_mismatch = boundary;
      first_mismatch_cycle = cycle;
      $display("FAIL cycle %0d: first boundary that differs from the chained model is %s", cycle,
               boundary_name[boundary]);
    end
    stop_on_failure();
  endfunction

  // Marker observation, the one probe the specification leaves to the testbench
  always @(negedge clk) begin
    if (rst_n === 1'b1 && dut.fe_cdc_valid === 1'b1 && dut.fe_cdc_tag.commit === 1'b1) begin
      markers_at_fe++;
    end
    if (rst_n === 1'b1 && dut.cpr_dm_valid === 1'b1 && dut.cpr_dm_tag.commit === 1'b1) begin
      marked_cpr_cycle = cycle;
    end
  end

  // With control modelled cycle by cycle the model places the marker itself
  always @(negedge clk) begin
    fd_top_dpi_now(cycle);
    if (model_on && rst_n === 1'b1) begin
      if (dut.fe_cdc_valid === 1'b1) begin
        if (adc_queue.size() == 0) begin
          check(1'b0, "front end output with no accepted ADC block");
        end else begin
          adc_block_t block;
          int marked;
          block = adc_queue.pop_front();
          marker_accept_cycle = dut.fe_cdc_tag.commit ? adc_accept_cycle[0] : marker_accept_cycle;
          marked = ctrl_cycle_on ? fd_top_dpi_marked(adc_accept_cycle[0]) :
              int'(dut.fe_cdc_tag.commit);
          void'(adc_accept_cycle.pop_front());
          fd_top_dpi_adc_block(block.xi, block.xq, block.yi, block.yq, marked);
          compare(B_FE, WIDE'({dut.fe_cdc_block, dut.fe_cdc_tag}));
        end
      end
      if (dut.cdc_tr_valid === 1'b1) compare(B_CDC, WIDE'({dut.cdc_tr_block, dut.cdc_tr_tag}));
      if (dut.cdc_tr_tone.valid === 1'b1) compare(B_TONE, WIDE'(dut.cdc_tr_tone));
      fd_top_dpi_timing_cycle(int'(dut.cdc_tr_valid === 1'b1));
      if (dut.tr_eq_valid === 1'b1)
        compare(B_TR, WIDE'({dut.tr_eq_centre, dut.tr_eq_block, dut.tr_eq_tag}));
      if (dut.eq_foe_valid === 1'b1) compare(B_EQ, WIDE'({dut.eq_foe_block, dut.eq_foe_tag}));
      if (dut.eq_tr_centroid.valid === 1'b1) compare(B_CENTROID, WIDE'(dut.eq_tr_centroid));
      if (dut.foe_fs_valid === 1'b1)
        compare(B_FOE, WIDE'({dut.foe_fs_block, dut.foe_fs_nco, dut.foe_fs_tag}));
      if (dut.fs_cpr_valid === 1'b1)
        compare(B_FS, WIDE'({dut.fs_cpr_block, dut.fs_cpr_frame, dut.fs_cpr_nco, dut.fs_cpr_tag}));
      if (dut.cpr_dm_valid === 1'b1)
        compare(B_CPR, WIDE'({dut.cpr_dm_block, dut.cpr_dm_frame, dut.cpr_dm_tag}));
      if (dut.cpr_eq_error.valid === 1'b1) compare(B_ERROR, WIDE'(dut.cpr_eq_error));
      if (dut.cpr_foe_freq.valid === 1'b1) compare(B_FREQ, WIDE'(dut.cpr_foe_freq));
      if (fec_valid === 1'b1)
        compare(B_FEC, WIDE'({fec_llr, fec_lane_mask, fec_frame_start, fec_start_lane, fec_damaged
                }));
    end
  end

  // FEC words to the channel's checker
  bit fec_check_on;
  always @(negedge clk) begin
    if (fec_check_on && rst_n === 1'b1 && fec_valid === 1'b1) begin
      void'(fd_fec_check_word(1, fec_llr, fec_lane_mask, int'(fec_frame_start),
                              int'(fec_start_lane), int'(fec_damaged)));
    end
  end

  // FEC port rules that hold in every test
  longint fec_words;
  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      check(fec_valid !== 1'b1, "fec_valid high during rst_n");
    end else if (fec_valid === 1'b1) begin
      fec_words++;
    end
  end

  // Loss-of-signal reference, fed from the front end status the control sees
  // Control registers the status once, so the status of cycle u acts at the end of u + 1.
  // The step runs just after the falling edge, after any register write of that edge.
  bit los_track;
  bit los_history[longint];
  bit los_status_valid;
  logic [POWER_W-1:0] los_status_power;

  always @(negedge clk) begin
    #1ps;
    if (los_track) begin
      los_history[cycle] = fd_top_dpi_los() [0];
      if (los_status_valid) begin
        void'(fd_top_dpi_los_block(int'(los_status_power)));
      end else begin
        void'(fd_top_dpi_los_idle());
      end
    end
    los_status_valid = dut.fe_ctrl_status.valid === 1'b1;
    los_status_power = dut.fe_ctrl_status.power;
  end

  // Resets ------------------------------------------------------------------

  // Tests that step acquisition themselves hold the sequencer after every rst_n, before any
  // signal can clear LOS. The write waits out control's reset synchronizer.
  bit acq_hold_on_reset;

  task automatic acq_hold();
    apb_write(REG_ACQ_CONTROL, 32'h1);
  endtask

  task automatic reset_slice(input int cycles);
    adc_accepting = 1'b0;
    adc_queue.delete();
    adc_accept_cycle.delete();
    rst_n = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    repeat (cycles) @(negedge clk);
    fd_top_dpi_ctrl_reset();
    fd_top_dpi_datapath_reset();
    // Control leaves its reset two edges after the pin rises
    fd_top_dpi_ctrl_start(cycle + 2);
    los_history.delete();
    los_track = 1'b1;
    adc_run = 1'b0;
    rst_n = 1'b1;
    if (acq_hold_on_reset) begin
      apb_idle(4);
      acq_hold();
    end
  endtask

  // Traffic restarts a few cycles after a reset release, so the first accepted block is certain
  task automatic start_traffic();
    adc_run = 1'b0;
    repeat (8) @(negedge clk);
    adc_accepting = 1'b1;
    adc_run = 1'b1;
  endtask

  task automatic wait_status_bit(input int bit_index, input bit value, input int limit,
                                 output bit reached);
    logic [31:0] data;
    reached = 1'b0;
    for (int i = 0; i < limit; i++) begin
      apb_read(REG_STATUS, data);
      if (data[bit_index] == value) begin
        reached = 1'b1;
        break;
      end
      repeat (8) @(negedge clk);
    end
  endtask

  // Commit of the current shadows once no commit is busy; returns the access-phase cycle
  task automatic commit_when_idle(output longint go_cycle);
    bit reached;
    wait_status_bit(ST_BUSY, 1'b0, 4000, reached);
    check(reached, "COMMIT_BUSY clears before a new commit");
    apb_write(REG_COMMIT, 32'h1);
    go_cycle = apb_last_access_cycle;
    fd_top_dpi_commit_copy(0);
  endtask

  // Tests ---------------------------------------------------------------------

  // Reset values, access types, range rules, strobes and errors
  task automatic test_registers();
    int count;
    int offset;
    int access;
    int reset_value;
    int mask;
    int shadowed;
    logic [31:0] data;
    bit error;
    int wait_states;
    count = fd_top_dpi_reg_count();
    apb_idle(20);

    // Reset values. CAPTURE_DATA has the wait states of a RAM read, and its test reads it.
    for (int i = 0; i < count; i++) begin
      fd_top_dpi_reg_info(i, offset, access, reset_value, mask, shadowed);
      if (offset == 'h490) continue;
      apb_read(12'(offset), data);
      // The automatic commit has filled the idle bank by now
      if (offset == 'h304) reset_value = 1;
      check(data == reset_value, $sformatf(
            "reset value of 0x%03x: 0x%08x, expected 0x%08x", offset, data, reset_value));
    end

    // Writes of every kind, checked by reading back
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < count; i++) begin
        logic [31:0] value;
        logic [ 3:0] strobe;
        fd_top_dpi_reg_info(i, offset, access, reset_value, mask, shadowed);
        if (offset == int'(REG_CONTROL) || offset == int'(REG_COMMIT) ||
            offset == int'(REG_IRQ_STATUS) || offset == int'(REG_STATUS))
          continue;
        value  = $urandom;
        strobe = round == 0 ? 4'hF : 4'($urandom);
        apb_write(12'(offset) | 12'($urandom_range(3)), value, strobe);
        if (offset < 'h300 && offset != int'(REG_ID) && offset != int'(REG_LANES))
          apb_read_check(12'(offset));
      end
    end

    // Range rules
    apb_write(12'h244, 32'h0000_C803);
    apb_read(12'h244, data);
    check(data == 32'h0000_8002, $sformatf("FRAME_FORMAT 3 and 200 store 2 and 128: 0x%08x", data));
    apb_write(12'h240, 32'h0000_0000);
    apb_read(12'h240, data);
    check(data == 32'h0000_0101, $sformatf("FS_LOCK 0 stores 1: 0x%08x", data));
    apb_write(12'h244, 32'h0000_0500);
    apb_read(12'h244, data);
    check(data == 32'h0000_1000, $sformatf("FRAME_FORMAT spacing 5 stores 16: 0x%08x", data));
    apb_write(12'h244, 32'h0000_8000, 4'b0010);
    apb_read(12'h244, data);
    check(data == 32'h0000_8000, $sformatf("strobed spacing byte alone: 0x%08x", data));
    apb_write(12'h250, 32'h0000_0303);
    apb_read_check(12'h250);
    apb_write(12'h1C0, 32'h0000_0003);
    apb_read_check(12'h1C0);

    // A write with no strobe changes nothing
    apb_write(REG_LOS_THRESHOLD, 32'h1234, 4'h0);
    apb_read_check(REG_LOS_THRESHOLD);

    // Unmapped and read-only accesses
    for (int i = 0; i < 40; i++) begin
      logic [11:0] address;
      int expected_error;
      address = 12'($urandom);
      void'(fd_top_dpi_read(int'(address), expected_error));
      if (expected_error == 0) continue;
      apb_access(1'b0, address, 32'h0, 4'h0, data, error, wait_states);
      check(error && data == 32'h0, $sformatf(
            "unmapped read 0x%03x: pslverr %0b data 0x%08x", address, error, data));
      apb_write(address, $urandom);
    end
    apb_write(REG_ID, 32'hFFFF_FFFF);
    apb_read_check(REG_ID);
    apb_write(REG_FE_POWER, 32'hFFFF_FFFF);
    apb_write(REG_STATUS, 32'hFFFF_FFFF);
    apb_read(REG_COMMIT, data);
    check(data == 32'h0, $sformatf("COMMIT reads 0: 0x%08x", data));

    // Back-to-back accesses with no idle cycle
    apb_idle_percent = 0;
    for (int i = 0; i < 16; i++) begin
      apb_write(REG_LOS_THRESHOLD, $urandom);
      apb_read_check(REG_LOS_THRESHOLD);
    end
    apb_idle_percent = 30;

    test_w1c_event();
  endtask

  // W1C write in the very cycle the loss-of-signal event sets the same bit
  task automatic test_w1c_event();
    logic [31:0] data;
    bit reached;
    int guard;
    acq_hold();
    apb_write(REG_LOS_THRESHOLD, 32'h40);
    apb_write(REG_LOS_COUNT, 32'h1);
    adc_stimulus = STIM_RANDOM;
    start_traffic();
    wait_status_bit(ST_LOS, 1'b0, 400, reached);
    check(reached, "LOS clears under strong traffic");
    apb_write(REG_IRQ_STATUS, 32'h3FF);
    fd_top_dpi_set_status(0);

    // The first weak block sets LOS, and a W1C of LOS_SET meets it on the same edge
    adc_stimulus = STIM_WEAK;
    guard = 0;
    @(negedge clk);
    while (!(dut.fe_ctrl_status.valid === 1'b1 &&
             dut.fe_ctrl_status.power < 32'(64 * 8 * LANES))) begin
      @(negedge clk);
      guard++;
      if (guard > 2000) break;
    end
    check(guard <= 2000, "weak block reaches control");
    apb_write(REG_IRQ_STATUS, 32'h1);
    apb_read(REG_IRQ_STATUS, data);
    check(data[IRQ_LOS_SET] == 1'b1, $sformatf(
          "LOS_SET set on the edge of a W1C of it stays set: IRQ_STATUS 0x%08x", data));
    apb_write(REG_IRQ_STATUS, 32'h1);
    apb_read(REG_IRQ_STATUS, data);
    check(data[IRQ_LOS_SET] == 1'b0, $sformatf("a later W1C clears LOS_SET: 0x%08x", data));
    adc_run = 1'b0;
  endtask

  // Marker placement, pending and merged commits, busy until commit_done
  task automatic test_commit();
    longint go_cycle;
    longint markers_before;
    logic [31:0] data;
    bit reached;
    longint busy_clear_cycle;
    int commit_idle;
    int commit_registers;
    if (!$value$plusargs("commit_idle=%d", commit_idle)) commit_idle = 200000;
    if (!$value$plusargs("commit_registers=%d", commit_registers)) commit_registers = 15;
    model_on = 1'b1;
    adc_stimulus = STIM_RANDOM;
    adc_idle_ppm = commit_idle;
    adc_burst_max = 6;
    start_traffic();
    wait_status_bit(ST_BUSY, 1'b0, 4000, reached);
    check(reached, "automatic commit finishes");

    for (int round = 0; round < 4; round++) begin
      markers_before = markers_at_fe;
      if (commit_registers[0]) apb_write(REG_FE_CONTROL, 32'($urandom) & 32'h000F_FF07);
      if (commit_registers[1]) apb_write(REG_TR_GAIN, 32'($urandom) & 32'h1F1F_1F1F);
      if (commit_registers[2]) apb_write(REG_FRAME_DEMAP, 32'($urandom) & 32'hFF);
      if (commit_registers[3]) apb_write(REG_CDC_BETA, 32'($urandom_range(4000)) - 32'd2000);
      commit_when_idle(go_cycle);

      // Busy holds until the marked block has left carrier recovery
      reached = 1'b0;
      for (int i = 0; i < 3000; i++) begin
        apb_read(REG_STATUS, data);
        if (!data[ST_BUSY]) begin
          reached = 1'b1;
          busy_clear_cycle = apb_last_access_cycle;
          break;
        end
      end
      check(reached, "COMMIT_BUSY clears after a software commit");
      check(markers_at_fe == markers_before + 1, $sformatf(
            "one marker per commit: %0d", markers_at_fe - markers_before));
      check(marker_accept_cycle >= go_cycle + 7, $sformatf(
            "marked block accepted at cycle %0d, the commit copy was at %0d",
            marker_accept_cycle,
            go_cycle
            ));
      check(marked_cpr_cycle > marker_accept_cycle && marked_cpr_cycle < busy_clear_cycle,
            $sformatf(
            "marker left carrier recovery at %0d before busy cleared at %0d",
            marked_cpr_cycle,
            busy_clear_cycle
            ));
      apb_read(REG_IRQ_STATUS, data);
      check(data[IRQ_COMMIT_DONE], "COMMIT_DONE set when busy clears");
      apb_write(REG_IRQ_STATUS, 32'h40);
      fd_top_dpi_commit_done();
      adc_idle_ppm = round % 2 == 0 ? 200 : commit_idle;
    end

    // GO while busy is held pending, further writes merge
    markers_before = markers_at_fe;
    commit_when_idle(go_cycle);
    apb_write(REG_COMMIT, 32'h1);
    apb_read(REG_STATUS, data);
    check(data[ST_BUSY] && data[ST_PENDING], $sformatf("GO while busy sets pending: 0x%08x", data));
    apb_write(REG_COMMIT, 32'h1);
    apb_write(REG_COMMIT, 32'h1);
    wait_status_bit(ST_PENDING, 1'b0, 4000, reached);
    check(reached, "pending commit starts");
    wait_status_bit(ST_BUSY, 1'b0, 4000, reached);
    check(reached, "merged commit finishes");
    check(markers_at_fe == markers_before + 2, $sformatf(
          "three GO writes while busy give two commits: %0d markers", markers_at_fe - markers_before
          ));
    adc_run = 1'b0;
    apb_idle(400);
  endtask

  // Enable, status and the irq level, each one cycle apart
  task automatic test_interrupts();
    logic [31:0] data;
    bit reached;
    adc_stimulus = STIM_RANDOM;
    start_traffic();
    wait_status_bit(ST_BUSY, 1'b0, 4000, reached);
    check(reached, "automatic commit finishes");
    apb_read(REG_IRQ_STATUS, data);
    check(data[IRQ_COMMIT_DONE], $sformatf("automatic commit sets COMMIT_DONE: 0x%08x", data));
    check(irq === 1'b0, "irq low while every enable is clear");
    adc_run = 1'b0;

    // Enable written in access cycle a: irq high from cycle a + 2
    apb_idle_percent = 0;
    apb_access_timed_enable(32'h40);
    apb_access_timed_enable(32'h0);
    apb_access_timed_enable(32'h40);

    // W1C of the status bit takes irq down in the same way
    apb_write(REG_IRQ_STATUS, 32'h40);
    check(irq === 1'b1, "irq still high in the cycle after the W1C access");
    @(negedge clk);
    check(irq === 1'b0, "irq low two cycles after the W1C access");
    apb_read(REG_IRQ_STATUS, data);
    check(data[IRQ_COMMIT_DONE] == 1'b0, "COMMIT_DONE cleared");
    apb_write(REG_IRQ_ENABLE, 32'h3FF);
    apb_idle(4);
    apb_read(REG_IRQ_STATUS, data);
    apb_idle(2);
    check(irq === (data[9:0] != 0), $sformatf(
          "irq %0b with every enable set and IRQ_STATUS 0x%08x", irq, data));
    apb_idle_percent = 30;
  endtask

  task automatic apb_access_timed_enable(input logic [31:0] enable);
    logic expected;
    expected = (enable[IRQ_COMMIT_DONE]) ? 1'b1 : 1'b0;
    apb_write(REG_IRQ_ENABLE, enable);
    // Falling edge of cycle a + 1
    check(irq === ~expected, $sformatf(
          "irq unchanged in the cycle after the enable write %0h", enable));
    @(negedge clk);
    check(irq === expected, $sformatf("irq follows the enable write %0h two cycles later", enable));
    apb_idle(2);
  endtask

  // rst_n and soft reset in mid-traffic, APB access in the first cycle after each
  task automatic test_resets();
    logic [31:0] data;
    bit error;
    int wait_states;
    bit reached;
    adc_stimulus  = STIM_RANDOM;
    adc_idle_ppm  = 20000;
    adc_burst_max = 3;
    acq_hold_on_reset = 1'b0;
    for (int gap = 0; gap < 4; gap++) begin
      start_traffic();
      apb_idle(200 + int'($urandom_range(100)));
      // rst_n in mid-traffic
      reset_slice(3);
      repeat (gap) @(negedge clk);
      apb_access(1'b0, REG_ID, 32'h0, 4'h0, data, error, wait_states);
      $display("read with its setup phase %0d cycles after the rst_n release: %0d wait states",
               gap, wait_states);
      check(!error && data == 32'h4644_0100 && wait_states <= 2, $sformatf(
            "read %0d cycles after rst_n: data 0x%08x pslverr %0b wait states %0d",
            gap,
            data,
            error,
            wait_states
            ));
      apb_access(1'b1, REG_LOS_THRESHOLD, 32'h55, 4'hF, data, error, wait_states);
      check(!error && wait_states == 0, "write right after rst_n");
      void'(fd_top_dpi_write(int'(REG_LOS_THRESHOLD), 32'h55, 32'hF));
      apb_read_check(REG_LOS_THRESHOLD);
      apb_read_check(REG_FE_CONTROL);
      acq_hold();
    end
    acq_hold_on_reset = 1'b1;

    // Soft reset in mid-traffic with the model following the datapath
    model_on = 1'b1;
    start_traffic();
    apb_idle(300);
    apb_write(REG_CONTROL, 32'h1);
    adc_accepting = 1'b0;
    apb_idle(40);
    apb_read(REG_STATUS, data);
    check(data[ST_SOFT_RESET] && !data[ST_BUSY], $sformatf("STATUS during soft reset: 0x%08x", data
          ));
    check(fec_valid !== 1'b1, "no FEC word during soft reset");
    // Release and an access in the very next cycle, without wait state
    adc_run = 1'b0;
    apb_idle(4);
    adc_queue.delete();
    adc_accept_cycle.delete();
    fd_top_dpi_datapath_reset();
    apb_idle_percent = 0;
    apb_write(REG_CONTROL, 32'h0);
    apb_read_check(REG_LOS_THRESHOLD);
    apb_idle_percent = 30;
    start_traffic();
    wait_status_bit(ST_BUSY, 1'b0, 4000, reached);
    check(reached, "automatic commit after soft reset finishes");
    apb_idle(300);

    // Soft reset during a commit: busy and marker state clear, no COMMIT_DONE, pending kept
    apb_write(REG_IRQ_STATUS, 32'h3FF);
    apb_idle_percent = 0;
    apb_write(REG_COMMIT, 32'h1);
    fd_top_dpi_commit_copy(0);
    apb_write(REG_COMMIT, 32'h1);
    apb_write(REG_CONTROL, 32'h1);
    model_on = 1'b0;
    adc_accepting = 1'b0;
    apb_read(REG_STATUS, data);
    check(!data[ST_BUSY] && data[ST_PENDING] && data[ST_SOFT_RESET], $sformatf(
          "soft reset during a commit: STATUS 0x%08x", data));
    apb_read(REG_IRQ_STATUS, data);
    check(!data[IRQ_COMMIT_DONE], $sformatf("no COMMIT_DONE from a cut commit: 0x%08x", data));
    apb_write(REG_CONTROL, 32'h0);
    apb_read(REG_STATUS, data);
    check(data[ST_BUSY], $sformatf("automatic commit after the release: 0x%08x", data));
    apb_idle_percent = 30;
    wait_status_bit(ST_PENDING, 1'b0, 4000, reached);
    check(reached, "pending commit runs after the automatic one");
    wait_status_bit(ST_BUSY, 1'b0, 4000, reached);
    check(reached, "pending commit finishes");
    adc_run = 1'b0;
    apb_idle(300);
  endtask

  // Loss of signal set and cleared, compared cycle by cycle with the rule
  task automatic test_los();
    logic [31:0] data;
    int reads;
    apb_write(REG_LOS_COUNT, 32'd20);
    adc_idle_ppm  = 100000;
    adc_burst_max = 4;
    for (int phase = 0; phase < 6; phase++) begin
      adc_stimulus  = phase % 2 == 0 ? STIM_RANDOM : STIM_WEAK;
      adc_amplitude = phase == 4 ? 14 : 32;
      start_traffic();
      reads = 0;
      repeat (60) begin
        longint setup_cycle;
        apb_read(REG_STATUS, data);
        setup_cycle = apb_last_access_cycle - 1;
        if (los_history.exists(setup_cycle)) begin
          check(data[ST_LOS] == los_history[setup_cycle], $sformatf(
                "STATUS.LOS %0b in cycle %0d, the rule gives %0b",
                data[ST_LOS],
                setup_cycle,
                los_history[setup_cycle]
                ));
          reads++;
        end
        if (phase == 2 && reads == 10) apb_write(REG_LOS_COUNT, 32'd5);
      end
      apb_read(REG_IRQ_STATUS, data);
      check(data[1:0] == 2'(fd_top_dpi_irq_status()), $sformatf(
            "LOS_SET and LOS_CLEAR 0x%08x, the rule gives 0x%08x", data, fd_top_dpi_irq_status()));
    end
    adc_amplitude = 32;
    // A stopped input counts as weak blocks
    adc_stimulus  = STIM_RANDOM;
    start_traffic();
    apb_write(REG_LOS_COUNT, 32'd2);
    apb_idle(600);
    adc_run = 1'b0;
    apb_idle(3 * 4096);
    apb_read(REG_STATUS, data);
    check(data[ST_LOS] == los_history[apb_last_access_cycle-1] && data[ST_LOS], $sformatf(
          "LOS after a stopped input: 0x%08x", data));
  endtask

  // Several frames end to end with random idle patterns and a commit in traffic
  task automatic test_end_to_end(input bit channel);
    longint go_cycle;
    int frames;
    logic [31:0] data;
    if (!$value$plusargs("frames=%d", frames)) frames = 4;
    model_on = 1'b1;
    adc_stimulus = STIM_FRAMES;
    if (channel) begin
      fd_channel_defaults();
      check(fd_channel_init(LANES, seed) == 0, "channel generator accepts the build size");
      fd_fec_check_init(LANES);
      fec_check_on = 1'b1;
      adc_stimulus = STIM_CHANNEL;
    end
    adc_idle_ppm  = 200;
    adc_burst_max = 1;
    start_traffic();
    apb_idle(FRAME_LEN / LANES);
    adc_idle_ppm  = 50000;
    adc_burst_max = 5;
    apb_write(REG_EQ_MU, 32'h000D_0B0B);
    apb_write(REG_FRAME_DEMAP, 32'h0000_0035);
    commit_when_idle(go_cycle);
    adc_idle_ppm  = 200;
    adc_burst_max = 1;
    while ((channel ? fd_channel_tx_symbols() : frame_symbol) < longint'(frames) * FRAME_LEN)
      apb_idle(64);
    apb_read(REG_FS_STATUS, data);
    $display("end to end: %0d FEC words, FS_STATUS 0x%08x", fec_words, data);
    check(fec_words > 0, "the slice locks and delivers FEC words");
    adc_run = 1'b0;
    apb_idle(400);
    if (channel) begin
      fd_fec_check_report();
      check(fd_fec_check_errors() == 0, $sformatf(
            "FEC checker reports %0d errors", fd_fec_check_errors()));
    end
  endtask

  // End-to-end channel tests
  `include "tb_top_e2e.svh"
  `include "tb_top_e2e64.svh"
  `include "tb_top_centering.svh"
  `include "tb_top_search.svh"
  `include "tb_top_scan.svh"
  `include "tb_top_acq.svh"
  `include "tb_top_acq_resets.svh"
  `include "tb_top_acq_restart.svh"
  `include "tb_top_reconfig.svh"
  `include "tb_top_blind.svh"
  `include "tb_top_perfmon.svh"
  `include "tb_top_soft_reset.svh"

  // Front end, frequency estimator, frame synchronizer and demapper. These
  // tests drive ports inside the units, which the gate netlist does not keep.
`ifndef FD_GATES
  `include "tb_top_units.svh"
`endif

  // Main ----------------------------------------------------------------------

  initial begin
    int lanes_ok;
    passed = 0;
    failed = 0;
    cycle = 0;
    first_mismatch = -1;
    // Power-on reset edge before the first clock edge, whatever the initial state
    rst_n = 1'b1;
    #(100ps);
    rst_n = 1'b0;
    adc_valid = 1'b0;
    adc_run = 1'b0;
    adc_accepting = 1'b0;
    adc_idle_ppm = 200;
    adc_burst_max = 1;
    adc_amplitude = 32;
    adc_stimulus = STIM_RANDOM;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    apb_idle_percent = 30;
    model_on = 1'b0;
    los_track = 1'b0;
    fec_check_on = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "registers";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 400000;
    // The register test reads the reset values, the readback test has no traffic, and the
    // acquisition tests let the sequencer run from reset
    acq_model_on = test_name == "acq" || test_name == "acq_los" || test_name == "acq_timeout" ||
        test_name == "acq_noise" || test_name == "acq_soft_reset" || test_name == "acq_pin_reset" ||
        test_name == "acq_write_copy" || test_name == "acq_soft_reset_copy" ||
        test_name == "acq_los_scan" || test_name == "acq_los_search" ||
        test_name == "acq_los_locked" || test_name == "acq_los_locked_search" ||
        test_name == "acq_los_locked_short_scan";
    // These tests compare every commit's start with control modelled cycle by cycle
    ctrl_cycle_on = acq_model_on || (test_name == "e2e_reload" && !$test$plusargs("reload_by_go")) ||
        test_name == "soft_reset_window";
    acq_hold_on_reset = !(acq_model_on || test_name == "registers" || test_name == "readbacks");
    void'($urandom(seed));
    lanes_ok = fd_top_dpi_init(LANES);
    check(lanes_ok == 0, "model accepts the build size");
    fd_top_dpi_cycle_mode(int'(ctrl_cycle_on));
    for (int b = 0; b < BOUNDARIES; b++) begin
      check(fd_top_dpi_width(b) <= WIDE, $sformatf(
            "boundary %s fits the compare width", boundary_name[b]));
    end
    known_prepare();

    @(negedge clk);
    reset_slice(4);
    apb_idle(4);

    case (test_name)
      "registers": test_registers();
      "commit": test_commit();
      "interrupts": test_interrupts();
      "resets": test_resets();
      "los": test_los();
      "end_to_end": test_end_to_end(1'b0);
      "end_to_end_channel": test_end_to_end(1'b1);
      default: begin
        bit known;
        e2e_run(test_name, known);
`ifndef FD_GATES
        if (!known) units_run(test_name, known);
`endif
        if (!known) search_run(test_name, known);
        if (!known) scan_run(test_name, known);
        if (!known) e2e64_run(test_name, known);
        if (!known) centering_run(test_name, known);
        if (!known) acq_run(test_name, known);
        if (!known) acq_resets_run(test_name, known);
        if (!known) acq_restart_run(test_name, known);
        if (!known) reconfig_run(test_name, known);
        if (!known) blind_run(test_name, known);
        if (!known) perfmon_run(test_name, known);
        if (!known) window_run(test_name, known);
        check(known, $sformatf("unknown test %s", test_name));
      end
    endcase

    // Closing report
    if (fd_top_dpi_errors() != 0)
      check(1'b0, $sformatf("model reported %0d errors", fd_top_dpi_errors()));
    for (int b = 0; b < BOUNDARIES; b++) begin
      if (fd_top_dpi_compared(b) != 0 || boundary_failures[b] != 0)
        $display(
            "boundary %-15s compared %0d, differ %0d",
            boundary_name[b],
            fd_top_dpi_compared(
                b
            ),
            boundary_failures[b]
        );
    end
    if (first_mismatch >= 0)
      $display(
          "first boundary that differs: %s at cycle %0d",
          boundary_name[first_mismatch],
          first_mismatch_cycle
      );
    $display("test %s seed %0d LANES %0d cycles %0d", test_name, seed, LANES, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "test %s failed", test_name);
    $finish;
  end

endmodule
