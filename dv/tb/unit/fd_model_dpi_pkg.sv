// Reference model imports and the shared check counters of the unit testbenches
package fd_model_dpi_pkg;
  import fd_pkg::*;

  localparam int SAMPLE_BLOCK_W = $bits(sample_block_t);
  localparam int SYMBOL_BLOCK_W = $bits(symbol_block_t);

  // Model set-up and layout
  import "DPI-C" function int fd_dpi_init(input int lanes);
  import "DPI-C" function int fd_dpi_errors();
  import "DPI-C" function int fd_dpi_bits(input int kind);
  import "DPI-C" function int fd_dpi_delay(input int which);
  import "DPI-C" function int fd_dpi_trig(input int phase);

  // Front end
  import "DPI-C" function void fd_dpi_fe_reset(input bit [$bits(fe_cfg_t)-1:0] active_cfg);
  import "DPI-C" function void fd_dpi_fe_block(
    input bit [$bits(fe_cfg_t)-1:0] active_cfg,
    input bit [$bits(adc_vec_t)-1:0] xi,
    input bit [$bits(adc_vec_t)-1:0] xq,
    input bit [$bits(adc_vec_t)-1:0] yi,
    input bit [$bits(adc_vec_t)-1:0] yq,
    input int commit,
    output bit [SAMPLE_BLOCK_W-1:0] out_block,
    output int out_tag,
    output bit [$bits(fe_status_t)-1:0] out_status
  );
  import "DPI-C" function int fd_dpi_fe_state(input int which);

  // Dispersion compensator
  import "DPI-C" function void fd_dpi_cdc_reset();
  import "DPI-C" function void fd_dpi_cdc_prepare(input int beta);
  import "DPI-C" function int fd_dpi_cdc_active_bank();
  import "DPI-C" function void fd_dpi_cdc_cfg(input bit [$bits(cdc_cfg_t)-1:0] active_cfg);
  import "DPI-C" function void fd_dpi_cdc_scan(
    output int started,
    output int done,
    output int beta
  );
  import "DPI-C" function void fd_dpi_cdc_block(
    input bit [SAMPLE_BLOCK_W-1:0] in_block,
    input int in_tag,
    output bit [SAMPLE_BLOCK_W-1:0] out_block,
    output int out_tag,
    output bit [$bits(tone_fb_t)-1:0] out_tone
  );

  // Timing recovery
  import "DPI-C" function void fd_dpi_tr_reset(input bit [$bits(tr_cfg_t)-1:0] active_cfg);
  import "DPI-C" function void fd_dpi_tr_tone(input bit [$bits(tone_fb_t)-1:0] tone);
  import "DPI-C" function void fd_dpi_tr_centroid(input bit [$bits(centroid_fb_t)-1:0] centroid);
  import "DPI-C" function int fd_dpi_tr_block(
    input bit [$bits(tr_cfg_t)-1:0] active_cfg,
    input bit [SAMPLE_BLOCK_W-1:0] in_block,
    input int in_tag
  );
  import "DPI-C" function int fd_dpi_tr_idle();
  import "DPI-C" function void fd_dpi_tr_output(
    output bit [SAMPLE_BLOCK_W-1:0] out_block,
    output int out_tag,
    output bit [$bits(centre_shift_t)-1:0] out_centre
  );
  import "DPI-C" function void fd_dpi_tr_status(output bit [$bits(tr_status_t)-1:0] status);
  import "DPI-C" function longint fd_dpi_tr_count(input int which);
  import "DPI-C" function int fd_dpi_tr_peek_step(input bit [$bits(tr_cfg_t)-1:0] active_cfg);
  import "DPI-C" function int fd_dpi_tr_peek_centre(input bit [$bits(tr_cfg_t)-1:0] active_cfg);

  // Equalizer
  import "DPI-C" function void fd_dpi_eq_reset(input bit [$bits(eq_cfg_t)-1:0] active_cfg);
  import "DPI-C" function void fd_dpi_eq_block(
    input bit [$bits(eq_cfg_t)-1:0] active_cfg,
    input bit [SAMPLE_BLOCK_W-1:0] in_block,
    input int in_tag,
    input bit [$bits(centre_shift_t)-1:0] in_centre,
    output bit [SYMBOL_BLOCK_W-1:0] out_block,
    output int out_tag,
    output bit [$bits(centroid_fb_t)-1:0] out_centroid
  );
  import "DPI-C" function void fd_dpi_eq_error(input bit [$bits(error_fb_t)-1:0] error_fb);
  import "DPI-C" function int fd_dpi_eq_count(input int which);
  import "DPI-C" function int fd_dpi_eq_tap(
    input int filter,
    input int tap,
    input int part
  );

  // Check counters
  int checks_passed = 0;
  int checks_failed = 0;
  int failures_by_kind[string];

  // Shows the first few failures of each kind, a kind being the message without its numbers
  function automatic string failure_kind(input string what);
    string kind;
    kind = "";
    for (int i = 0; i < what.len(); i++) begin
      if (what[i] < "0" || what[i] > "9") kind = {kind, string'(what[i])};
    end
    return kind;
  endfunction

  function automatic void check(input bit ok, input string what);
    string kind;
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      kind = failure_kind(what);
      if (!failures_by_kind.exists(kind)) failures_by_kind[kind] = 0;
      if (failures_by_kind[kind] < 3) $display("%0t FAIL %s", $time, what);
      failures_by_kind[kind]++;
      // Deliberate test bugs stop at their first failed check
      if ($test$plusargs("stop_on_fail")) begin
        $display("%0d passed, %0d failed", checks_passed, checks_failed);
        $fatal(1, "stopped at the first failed check");
      end
    end
  endfunction

  // The model's packed layout must match fd_pkg at this size
  function automatic void check_layout();
    check(fd_dpi_init(LANES) == 0, "model accepts LANES");
    check(fd_dpi_bits(0) == $bits(sample_block_t), "sample_block_t width");
    check(fd_dpi_bits(1) == $bits(symbol_block_t), "symbol_block_t width");
    check(fd_dpi_bits(2) == $bits(fe_cfg_t), "fe_cfg_t width");
    check(fd_dpi_bits(3) == $bits(cdc_cfg_t), "cdc_cfg_t width");
    check(fd_dpi_bits(4) == $bits(tr_cfg_t), "tr_cfg_t width");
    check(fd_dpi_bits(5) == $bits(eq_cfg_t), "eq_cfg_t width");
    check(fd_dpi_bits(6) == $bits(tone_fb_t), "tone_fb_t width");
    check(fd_dpi_bits(7) == $bits(centroid_fb_t), "centroid_fb_t width");
    check(fd_dpi_bits(8) == $bits(error_fb_t), "error_fb_t width");
    check(fd_dpi_bits(15) == $bits(centre_shift_t), "centre_shift_t width");
    check(fd_dpi_delay(3) == DELAY_EQ_LONG, "DELAY_EQ_LONG");
    check(fd_dpi_delay(1) == DELAY_CENTROID, "DELAY_CENTROID");
  endfunction

  // Prints the closing line and fails the run on any failed check or model error
  function automatic void finish_report();
    check(fd_dpi_errors() == 0, "reference model reports no error");
    foreach (failures_by_kind[kind]) $display("failures %0d x %s", failures_by_kind[kind], kind);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1);
    $finish;
  endfunction

  // Random 12-bit component with the nominal RMS of 512
  function automatic comp_t random_component(input int amplitude);
    int value;
    value = int'($urandom_range(2 * amplitude)) - amplitude;
    return comp_t'(value);
  endfunction
endpackage
