// One-read one-write RAM wrapper. Simulation uses the behavioural array.
// Synthesis builds arrays over 4,096 bits from ASAP7 register-file macros,
// tiled in banks of the macro depth and columns of its width, and keeps
// smaller arrays in flops.
module fd_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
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
    localparam fd_ram_pkg::macro_e MACRO = fd_ram_pkg::smallest_tiling(DEPTH, WIDTH, 1'b0);
    localparam int WORDS = fd_ram_pkg::MACRO_DEPTH[MACRO];
    localparam int BITS = fd_ram_pkg::MACRO_WIDTH[MACRO];
    localparam int MACRO_ADDR_W = $clog2(WORDS);
    localparam int BANKS = (DEPTH + WORDS - 1) / WORDS;
    localparam int COLUMNS = (WIDTH + BITS - 1) / BITS;
    localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int PADDED_ADDR_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;

    logic [PADDED_ADDR_W-1:0] write_addr_padded;
    logic [PADDED_ADDR_W-1:0] read_addr_padded;
    logic [COLUMNS*BITS-1:0] write_data_padded;
    logic [BANK_W-1:0] write_bank;
    logic [BANK_W-1:0] read_bank;
    logic [BANK_W-1:0] read_bank_q;
    logic [COLUMNS*BITS-1:0] bank_data[BANKS];

    assign write_addr_padded = PADDED_ADDR_W'(write_addr);
    assign read_addr_padded  = PADDED_ADDR_W'(read_addr);
    assign write_data_padded = (COLUMNS * BITS)'(write_data);

    // Bank select
    if (BANKS > 1) begin : g_banks
      assign write_bank = BANK_W'(write_addr_padded[PADDED_ADDR_W-1:MACRO_ADDR_W]);
      assign read_bank  = BANK_W'(read_addr_padded[PADDED_ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_one_bank
      assign write_bank = '0;
      assign read_bank  = '0;
    end

    // Bank on macro outputs
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_bank_q <= read_bank;
      end
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic bank_write;
      logic bank_read;
      assign bank_write = write_enable && (write_bank == BANK_W'(bank));
      assign bank_read  = read_enable && (read_bank == BANK_W'(bank));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [BITS-1:0] column_write_data;
        logic [BITS-1:0] column_read_data;
        assign column_write_data = write_data_padded[column*BITS+:BITS];
        assign bank_data[bank][column*BITS+:BITS] = column_read_data;

        if (MACRO == fd_ram_pkg::REGFILE_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .wen_in   (bank_write),
              .ren_in   (bank_read),
              .waddr_in (write_addr_padded[MACRO_ADDR_W-1:0]),
              .raddr_in (read_addr_padded[MACRO_ADDR_W-1:0]),
              .wdata_in (column_write_data),
              .wmask_in ('1),
              .rdata_out(column_read_data)
          );
        end else if (MACRO == fd_ram_pkg::REGFILE_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .wen_in   (bank_write),
              .ren_in   (bank_read),
              .waddr_in (write_addr_padded[MACRO_ADDR_W-1:0]),
              .raddr_in (read_addr_padded[MACRO_ADDR_W-1:0]),
              .wdata_in (column_write_data),
              .wmask_in ('1),
              .rdata_out(column_read_data)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .wen_in   (bank_write),
              .ren_in   (bank_read),
              .waddr_in (write_addr_padded[MACRO_ADDR_W-1:0]),
              .raddr_in (read_addr_padded[MACRO_ADDR_W-1:0]),
              .wdata_in (column_write_data),
              .wmask_in ('1),
              .rdata_out(column_read_data)
          );
        end
      end
    end

    assign read_data = bank_data[read_bank_q][WIDTH-1:0];

  end else begin : g_array
    logic [WIDTH-1:0] mem_q[DEPTH];

    // Write port
    always_ff @(posedge clk) begin
      if (write_enable) begin
        mem_q[write_addr] <= write_data;
      end
    end

    // Read port, old data on collision
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= mem_q[read_addr];
      end
    end
  end

endmodule
