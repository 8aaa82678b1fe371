// Tag queue of carrier recovery. The tag, frame tag and pilot bits of every
// aligned block wait in a RAM until its finished block is read from the back,
// and then follow it through the back's BACK_LAT stages.
module fd_carrier_tags
  import fd_pkg::*;
  import fd_carrier_pkg::*;
#(
    parameter int DEPTH = 2
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_write,
    input  block_tag_t  in_tag,
    input  frame_tag_t  in_frame,
    input  pilot_refs_t in_pilots,
    input  logic        in_read,
    output block_tag_t  out_tag,
    output frame_tag_t  out_frame,
    output pilot_refs_t out_pilots
);

  localparam int TAG_ADDR_W = $clog2(DEPTH);

  // Tag words
  typedef struct packed {
    block_tag_t  tag;
    frame_tag_t  frame;
    pilot_refs_t pilots;
  } tag_word_t;

  // Tag line addressing
  typedef logic [TAG_ADDR_W-1:0] tag_addr_t;

  function automatic tag_addr_t next_tag(tag_addr_t address);
    return (address == tag_addr_t'(DEPTH - 1)) ? '0 : address + tag_addr_t'(1);
  endfunction

  tag_addr_t tag_write_addr_q;
  tag_addr_t tag_read_addr_q;
  tag_word_t tag_write;
  tag_word_t tag_read_data;
  tag_word_t tag_q[1:BACK_LAT-1];
  logic [BACK_LAT-1:0] tag_valid_q;

  assign tag_write = '{tag: in_tag, frame: in_frame, pilots: in_pilots};

  // Tag line addresses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_write_addr_q <= '0;
      tag_read_addr_q <= '0;
      tag_valid_q <= '0;
    end else begin
      if (in_write) begin
        tag_write_addr_q <= next_tag(tag_write_addr_q);
      end
      if (in_read) begin
        tag_read_addr_q <= next_tag(tag_read_addr_q);
      end
      tag_valid_q <= {tag_valid_q[BACK_LAT-2:0], in_read};
    end
  end

  // Tag line RAM
  fd_ram_1r1w #(
      .WIDTH($bits(tag_word_t)),
      .DEPTH(DEPTH)
  ) u_tag_line (
      .clk         (clk),
      .write_enable(in_write),
      .write_addr  (tag_write_addr_q),
      .write_data  (tag_write),
      .read_enable (in_read),
      .read_addr   (tag_read_addr_q),
      .read_data   (tag_read_data)
  );

  // Tag pipeline
  always_ff @(posedge clk) begin
    if (tag_valid_q[0]) begin
      tag_q[1] <= tag_read_data;
    end
    for (int stage = 2; stage < BACK_LAT; stage++) begin
      if (tag_valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // Output assignments
  assign out_tag = tag_q[BACK_LAT-1].tag;
  assign out_frame = tag_q[BACK_LAT-1].frame;
  assign out_pilots = tag_q[BACK_LAT-1].pilots;

  /* verilator lint_off UNUSEDSIGNAL */
  // The last tag valid equals the back's output valid.
  logic unused_valid;
  assign unused_valid = tag_valid_q[BACK_LAT-1];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
