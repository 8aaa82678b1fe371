// Single-port RAM wrapper. Simulation uses the behavioural array. Synthesis
// builds arrays over 4,096 bits from ASAP7 single-port macros, tiled in banks
// of the macro depth and columns of its width, and keeps smaller arrays in
// flops.
module fd_ram_1rw #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

`ifdef SYNTHESIS
  localparam int MACRO_BITS_MIN = 4096;
  localparam bit USE_MACRO = WIDTH * DEPTH > MACRO_BITS_MIN;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // Macro tiling
  if (USE_MACRO) begin : g_macro
    localparam fd_ram_pkg::macro_e MACRO = fd_ram_pkg::smallest_tiling(DEPTH, WIDTH, 1'b1);
    localparam int WORDS = fd_ram_pkg::MACRO_DEPTH[MACRO];
    localparam int BITS = fd_ram_pkg::MACRO_WIDTH[MACRO];
    localparam int MACRO_ADDR_W = $clog2(WORDS);
    localparam int BANKS = (DEPTH + WORDS - 1) / WORDS;
    localparam int COLUMNS = (WIDTH + BITS - 1) / BITS;
    localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int PADDED_ADDR_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;

    logic [PADDED_ADDR_W-1:0] addr_padded;
    logic [COLUMNS*BITS-1:0] write_data_padded;
    logic [BANK_W-1:0] bank_select;
    logic [BANK_W-1:0] read_bank_q;
    logic [COLUMNS*BITS-1:0] bank_data[BANKS];

    assign addr_padded = PADDED_ADDR_W'(addr);
    assign write_data_padded = (COLUMNS * BITS)'(write_data);

    // Bank select
    if (BANKS > 1) begin : g_banks
      assign bank_select = BANK_W'(addr_padded[PADDED_ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_one_bank
      assign bank_select = '0;
    end

    // Bank on macro outputs
    always_ff @(posedge clk) begin
      if (enable && !write_enable) begin
        read_bank_q <= bank_select;
      end
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic bank_enable;
      assign bank_enable = enable && (bank_select == BANK_W'(bank));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [BITS-1:0] column_write_data;
        logic [BITS-1:0] column_read_data;
        assign column_write_data = write_data_padded[column*BITS+:BITS];
        assign bank_data[bank][column*BITS+:BITS] = column_read_data;

        if (MACRO == fd_ram_pkg::SRAM_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (bank_enable),
              .we_in  (write_enable),
              .addr_in(addr_padded[MACRO_ADDR_W-1:0]),
              .wd_in  (column_write_data),
              .rd_out (column_read_data)
          );
        end else if (MACRO == fd_ram_pkg::SRAM_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (bank_enable),
              .we_in  (write_enable),
              .addr_in(addr_padded[MACRO_ADDR_W-1:0]),
              .wd_in  (column_write_data),
              .rd_out (column_read_data)
          );
        end else if (MACRO == fd_ram_pkg::SRAM_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (bank_enable),
              .we_in  (write_enable),
              .addr_in(addr_padded[MACRO_ADDR_W-1:0]),
              .wd_in  (column_write_data),
              .rd_out (column_read_data)
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (bank_enable),
              .we_in  (write_enable),
              .addr_in(addr_padded[MACRO_ADDR_W-1:0]),
              .wd_in  (column_write_data),
              .rd_out (column_read_data)
          );
        end
      end
    end

    assign read_data = bank_data[read_bank_q][WIDTH-1:0];

  end else begin : g_array
    logic [WIDTH-1:0] mem_q[DEPTH];

    // Read or write
    always_ff @(posedge clk) begin
      if (enable) begin
        if (write_enable) begin
          mem_q[addr] <= write_data;
        end else begin
          read_data <= mem_q[addr];
        end
      end
    end
  end

endmodule
