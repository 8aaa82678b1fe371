// Acquisition sequencer definitions
package fd_ctrl_acq_pkg;
  import fd_pkg::*;
  import fd_ctrl_pkg::*;

  // Register addresses
  localparam reg_addr_t ADDR_ACQ_CONTROL = 12'h080;
  localparam reg_addr_t ADDR_ACQ_STATUS = 12'h084;
  localparam reg_addr_t ADDR_ACQ_RESTARTS = 12'h088;
  localparam reg_addr_t ADDR_ACQ_LIMIT_FIRST = 12'h0A0;

  // Limit sizes
  localparam int ACQ_LIMIT_W = 24;
  localparam int ACQ_LIMITS = 8;
  localparam int ACQ_STEP_W = 4;

  // Sequencer steps
  typedef enum logic [ACQ_STEP_W-1:0] {
    ACQ_OFF    = 4'd0,
    ACQ_DETECT = 4'd1,
    ACQ_SCAN   = 4'd2,
    ACQ_TIMING = 4'd3,
    ACQ_CMA    = 4'd4,
    ACQ_SEARCH = 4'd5,
    ACQ_FRAME  = 4'd6,
    ACQ_PILOT  = 4'd7,
    ACQ_RDE    = 4'd8,
    ACQ_DD     = 4'd9
  } acq_step_e;

  typedef logic [ACQ_LIMIT_W-1:0] acq_limit_t;

  // Sequencer shadow writes
  typedef struct packed {
    logic scan_start;
    logic timing_loop_write;
    logic timing_loop;
    logic timing_track_write;
    logic timing_track;
    logic freeze_write;
    logic freeze;
    logic tap_init;
    logic mode_write;
    eq_mode_e mode;
    logic foe_track_write;
    logic foe_track;
    logic search_start;
    logic row_exchange;
    logic y_shift_write;
    logic signed [3:0] y_shift;
  } acq_write_t;

  // Limits by step - 1, none for OFF and DD
  localparam acq_limit_t [ACQ_LIMITS-1:0] ACQ_LIMIT_RESET = '{
      ACQ_LIMIT_W'((1 << 16) / LANES),
      ACQ_LIMIT_W'((1 << 14) / LANES),
      ACQ_LIMIT_W'(8 * (1 << 14) / LANES),
      ACQ_LIMIT_W'(2 * FOE_SEARCH_BLOCKS),
      ACQ_LIMIT_W'((1 << 18) / LANES),
      ACQ_LIMIT_W'((1 << 16) / LANES),
      ACQ_LIMIT_W'(4096),
      ACQ_LIMIT_W'(0)
  };

endpackage
