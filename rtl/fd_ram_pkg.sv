// RAM macros and macro choice
package fd_ram_pkg;

  // Register files for the one-read one-write wrapper, then single-port
  // macros for the single-port wrapper
  typedef enum int {
    REGFILE_128X64,
    REGFILE_64X64,
    REGFILE_32X46,
    SRAM_256X256,
    SRAM_64X256,
    SRAM_128X64,
    SRAM_2048X39
  } macro_e;

  localparam int MACRO_COUNT = 7;
  localparam int MACRO_DEPTH[MACRO_COUNT] = '{128, 64, 32, 256, 64, 128, 2048};
  localparam int MACRO_WIDTH[MACRO_COUNT] = '{64, 64, 46, 256, 256, 64, 39};
  localparam bit MACRO_SINGLE_PORT[MACRO_COUNT] = '{0, 0, 0, 1, 1, 1, 1};
  // Macro areas in 0.001 um2, from the PDK's liberty files
  localparam int MACRO_AREA[MACRO_COUNT] = '{
      275188,
      229324,
      82413,
      2751883,
      1517411,
      343985,
      3353857
  };

  // The macro of the wrapper's kind that tiles a depth x width array in the
  // least area. A tie goes to the macro listed first.
  function automatic macro_e smallest_tiling(int depth, int width, bit single_port);
    longint best_area;
    longint area;
    int tiles;
    macro_e best;
    bit found;
    best = REGFILE_128X64;
    best_area = 0;
    found = 1'b0;
    for (int macro = 0; macro < MACRO_COUNT; macro++) begin
      if (MACRO_SINGLE_PORT[macro] == single_port) begin
        tiles = ((depth + MACRO_DEPTH[macro] - 1) / MACRO_DEPTH[macro]) *
            ((width + MACRO_WIDTH[macro] - 1) / MACRO_WIDTH[macro]);
        area = longint'(tiles) * longint'(MACRO_AREA[macro]);
        if (!found || area < best_area) begin
          best = macro_e'(macro);
          best_area = area;
          found = 1'b1;
        end
      end
    end
    return best;
  endfunction

endpackage
