// Top-level tests of the front end, frequency estimator, frame synchronizer and demapper, and
// of the status readbacks after a reset, included in tb_top

  localparam int UNITS_BLOCK_W = $bits(symbol_block_t);
  localparam int UNITS_NCO_W = $bits(nco_tag_t);

  // Block-level model and the symbol stream generator shared by the tests below
  import "DPI-C" function int fdb_init(input int lanes);
  import "DPI-C" function int fdb_model_errors();
  import "DPI-C" function void fdb_gen_init(
    input int lanes,
    input int seed
  );
  import "DPI-C" function void fdb_gen_seeds(
    input int seed_x,
    input int seed_y
  );
  import "DPI-C" function void fdb_gen_frame(
    input int format,
    input int spacing
  );
  import "DPI-C" function void fdb_gen_index(input int index);
  import "DPI-C" function void fdb_gen_channel(
    input int  noise_only,
    input real noise_rms,
    input real amplitude,
    input int  swap,
    input int  quad_x,
    input int  quad_y
  );
  import "DPI-C" function void fdb_gen_phase(
    input real phase,
    input real freq,
    input real linewidth
  );
  import "DPI-C" function void fdb_gen_y_delay(input int symbols);
  import "DPI-C" function int fdb_gen_block(
    output bit [UNITS_BLOCK_W-1:0] block,
    input int slot
  );
  import "DPI-C" function void fdb_gen_skip();
  import "DPI-C" function int fdb_gen_tx(
    input int slot,
    input int pol,
    input int lane,
    input int imag
  );
  import "DPI-C" function int fdb_gen_tx_index(input int slot);
  import "DPI-C" function int fdb_gen_current_index();

  `include "tb_top_frontend.svh"
  `include "tb_top_freq.svh"
  `include "tb_top_framesync.svh"
  `include "tb_top_demapper.svh"
  `include "tb_top_readbacks.svh"

  task automatic units_run(input string name, output bit known);
    known = 1'b1;
    case (name)
      "frontend": test_frontend();
      "freq": test_freq();
      "framesync": test_framesync();
      "demapper": test_demapper();
      "readbacks": test_readbacks();
      default: known = 1'b0;
    endcase
  endtask
