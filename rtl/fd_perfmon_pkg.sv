// Performance monitor definitions
package fd_perfmon_pkg;
  import fd_pkg::*;

  // Register interface, the same widths as control's
  localparam int PM_ADDR_W = 12;
  localparam int PM_REG_W = 32;
  localparam int PM_STRB_W = PM_REG_W / 8;

  typedef logic [PM_ADDR_W-1:0] pm_addr_t;
  typedef logic [PM_REG_W-1:0] pm_word_t;
  typedef logic [PM_STRB_W-1:0] pm_strb_t;

  // Register map
  localparam pm_addr_t ADDR_PM_CONTROL = 12'h400;
  localparam pm_addr_t ADDR_PM_SLIP_COUNT = 12'h404;
  localparam pm_addr_t ADDR_PM_FOE_FREQ = 12'h408;
  localparam pm_addr_t ADDR_PM_FOE_INTEGRATOR = 12'h40C;
  localparam pm_addr_t ADDR_PM_CDC_BETA = 12'h410;
  localparam pm_addr_t ADDR_PM_CDC_SCAN_BETA = 12'h414;
  localparam pm_addr_t ADDR_PM_PILOTS_X = 12'h420;
  localparam pm_addr_t ADDR_PM_DECISION_ERRORS_X = 12'h424;
  localparam pm_addr_t ADDR_PM_SIGNAL_X_LO = 12'h428;
  localparam pm_addr_t ADDR_PM_SIGNAL_X_HI = 12'h42C;
  localparam pm_addr_t ADDR_PM_ERROR_X_LO = 12'h430;
  localparam pm_addr_t ADDR_PM_ERROR_X_HI = 12'h434;
  localparam pm_addr_t ADDR_PM_PILOTS_Y = 12'h440;
  localparam pm_addr_t ADDR_PM_DECISION_ERRORS_Y = 12'h444;
  localparam pm_addr_t ADDR_PM_SIGNAL_Y_LO = 12'h448;
  localparam pm_addr_t ADDR_PM_SIGNAL_Y_HI = 12'h44C;
  localparam pm_addr_t ADDR_PM_ERROR_Y_LO = 12'h450;
  localparam pm_addr_t ADDR_PM_ERROR_Y_HI = 12'h454;
  localparam pm_addr_t ADDR_CAPTURE_CONTROL = 12'h480;
  localparam pm_addr_t ADDR_CAPTURE_STATUS = 12'h484;
  localparam pm_addr_t ADDR_CAPTURE_FIRST = 12'h488;
  localparam pm_addr_t ADDR_CAPTURE_INDEX = 12'h48C;
  localparam pm_addr_t ADDR_CAPTURE_DATA = 12'h490;

  // Field positions
  localparam int PM_CONTROL_SNAPSHOT = 0;
  localparam int PM_CONTROL_CLEAR = 1;
  localparam int CAPTURE_CONTROL_START = 4;
  localparam int CAPTURE_CONTROL_ABORT = 5;
  localparam int CAPTURE_STATUS_COUNT = 16;
  localparam int CAPTURE_FIRST_LOCK = 16;

  // Pilot measurements
  localparam int PILOT_GROUP = (LANES < 16) ? LANES : 16;
  localparam int PILOT_GROUPS = LANES / PILOT_GROUP;
  localparam int PILOT_QUADS = (PILOT_GROUPS + 3) / 4;
  localparam int ERROR_W = DATA_W + 1;
  localparam int SQUARE_W = 2 * ERROR_W - 3;
  localparam int ENERGY_W = SQUARE_W + 1;
  localparam int BLOCK_ENERGY_W = ENERGY_W + 3;
  localparam int BLOCK_COUNT_W = 4;
  localparam int ENERGY_SUM_W = 48;
  localparam int PILOT_COUNT_W = 32;
  localparam int SLIP_COUNT_W = 16;

  // Block sums of one polarization
  typedef struct packed {
    logic [BLOCK_ENERGY_W-1:0] signal;
    logic [BLOCK_ENERGY_W-1:0] error;
    logic [BLOCK_COUNT_W-1:0]  pilots;
    logic [BLOCK_COUNT_W-1:0]  decision_errors;
  } pilot_sums_t;

  // Live and snapshot values of one polarization
  typedef struct packed {
    logic [ENERGY_SUM_W-1:0]  signal;
    logic [ENERGY_SUM_W-1:0]  error;
    logic [PILOT_COUNT_W-1:0] pilots;
    logic [PILOT_COUNT_W-1:0] decision_errors;
    logic [SLIP_COUNT_W-1:0]  slips;
  } pol_counts_t;

  typedef struct packed {
    pol_counts_t x;
    pol_counts_t y;
  } pm_counts_t;

  typedef struct packed {
    logic signed [NCO_W-1:0] foe_freq;
    logic signed [NCO_W-1:0] foe_integrator;
    logic signed [31:0] cdc_beta;
    logic signed [31:0] cdc_scan_beta;
  } pm_readbacks_t;

  // Readbacks of units in reset. The cdc_beta field is never registered, because the
  // monitor shows control's active copy there.
  localparam pm_readbacks_t PM_READBACKS_RESET = '{
      foe_freq: FOE_STATUS_RESET.freq,
      foe_integrator: FOE_INTEGRATOR_RESET,
      cdc_beta: '0,
      cdc_scan_beta: CDC_STATUS_RESET.scan_beta
  };

  // Capture buffer
  localparam int CAPTURE_ENTRIES = 4096;
  localparam int CAPTURE_LANES = (LANES < 16) ? LANES : 16;
  localparam int CAPTURE_DEPTH = CAPTURE_ENTRIES / CAPTURE_LANES;
  localparam int CAPTURE_LANE_W = $clog2(CAPTURE_LANES);
  localparam int CAPTURE_ADDR_W = $clog2(CAPTURE_DEPTH);
  localparam int CAPTURE_ENTRY_W = $clog2(CAPTURE_ENTRIES);
  localparam int CAPTURE_COUNT_W = CAPTURE_ENTRY_W + 1;
  localparam int CAPTURE_INDEX_W = CAPTURE_ENTRY_W + 1;
  localparam int CAPTURE_SYMBOL_W = 4 * DATA_W;
  localparam int CAPTURE_WIDTH = CAPTURE_LANES * CAPTURE_SYMBOL_W;

  typedef enum logic [1:0] {
    TRIGGER_IMMEDIATE   = 2'd0,
    TRIGGER_FRAME_START = 2'd1,
    TRIGGER_SLIP        = 2'd2
  } capture_trigger_e;

  typedef enum logic [1:0] {
    CAPTURE_IDLE    = 2'd0,
    CAPTURE_ARMED   = 2'd1,
    CAPTURE_RUNNING = 2'd2
  } capture_state_e;

  typedef struct packed {
    logic busy;
    logic running;
    logic done;
    logic aborted;
    logic marked;
    logic [CAPTURE_COUNT_W-1:0] count;
    logic [INDEX_W-1:0] first_index;
    logic first_lock;
  } capture_status_t;

endpackage
