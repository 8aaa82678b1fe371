// Demapper scaling path. The noise estimate of each polarization sets the
// LLR gains and level products of both copies, while the block waits in a
// RAM line and the payload ranks are counted. The block then leaves for the
// LLR lanes with its lane sideband, one valid copy per group of lanes.
module fd_demapper_scale
  import fd_pkg::*;
  import fd_demapper_pkg::*;
(
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  logic                                                          aligned_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The noise shift goes to the noise estimates
    input  align_shared_t                                                 aligned,
    /* verilator lint_on UNUSEDSIGNAL */
    input  symbol_block_t                                                 aligned_block,
    input  logic          [    LANES-1:0]                                 aligned_epoch,
    input  logic          [    LANES-1:0]                                 aligned_damaged,
    input  logic          [    LANES-1:0]                                 aligned_start,
    input  logic          [    LANES-1:0]                                 aligned_header,
    input  logic          [    LANES-1:0]                                 aligned_pilot,
    input  logic          [          1:0]                                 noise_valid,
    input  logic          [          1:0][    POSITION_W-1:0]             noise_position,
    input  logic          [          1:0][    MANTISSA_W-1:0]             noise_mantissa,
    output logic          [DM_GROUPS-1:0][DM_SIDE_STAGES-1:0]             lane_valid,
    output symbol_block_t                                                 lane_block,
    output logic          [    LANES-1:0]                                 lane_copy,
    output logic          [DM_COPIES-1:0][               1:0]             lane_format,
    output logic          [DM_COPIES-1:0][     DM_COPIES-1:0][GAIN_W-1:0] lane_gain,
    output level_set_t    [DM_COPIES-1:0][     DM_COPIES-1:0]             lane_level,
    output logic                                                          llr_valid,
    output side_lane_t    [    LANES-1:0]                                 llr_lane,
    output side_shared_t                                                  llr_shared,
    output logic                                                          commit_done
);

  // Local sizes
  localparam int COPIES = DM_COPIES;
  localparam int ALIGN_STAGE = DM_ALIGN_STAGE;
  localparam int CONTROL_STAGE = DM_CONTROL_STAGE;
  localparam int SYMBOL_STAGE = DM_SYMBOL_STAGE;
  localparam int LLR_STAGE = DM_LLR_STAGE;
  localparam int SIDE_STAGES = DM_SIDE_STAGES;
  localparam int PIPE_STAGES = LLR_STAGE - ALIGN_STAGE;
  localparam int CONTROL_DEPTH = DM_CONTROL_DEPTH;
  localparam int LINE_DEPTH = DM_LINE_DEPTH;
  localparam int CONTROL_ADDR_W = $clog2(CONTROL_DEPTH);
  localparam int LINE_ADDR_W = $clog2(LINE_DEPTH);
  // Lanes per valid copy
  localparam int GROUP_LANES = DM_GROUP_LANES;
  localparam int GROUPS = LANES / GROUP_LANES;

  // Line addressing
  typedef logic [CONTROL_ADDR_W-1:0] control_addr_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;

  function automatic control_addr_t next_control(control_addr_t address);
    return (address == control_addr_t'(CONTROL_DEPTH - 1)) ? '0 : address + control_addr_t'(1);
  endfunction

  function automatic line_addr_t next_line(line_addr_t address);
    return (address == line_addr_t'(LINE_DEPTH - 1)) ? '0 : address + line_addr_t'(1);
  endfunction

  // Valid pipeline index
  function automatic int pipe_index(int stage);
    return stage - ALIGN_STAGE - 1;
  endfunction

  // Payload lanes of locked blocks
  logic [LANES-1:0] payload;

  assign payload = {LANES{aligned.lock}} & ~aligned_header & ~aligned_pilot;

  // Stage valids after alignment
  logic [PIPE_STAGES-1:0] pipe_valid_q;

  // Pipeline valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[PIPE_STAGES-2:0], aligned_valid};
    end
  end

  // Control line to noise power
  typedef struct packed {
    copy_fields_t [COPIES-1:0] copy;
    logic [LANES-1:0] payload;
  } control_word_t;

  // Control line
  logic control_valid;
  logic control_read;
  control_addr_t control_write_addr_q;
  control_addr_t control_read_addr_q;
  control_word_t control_data;

  assign control_valid = pipe_valid_q[pipe_index(CONTROL_STAGE)];
  assign control_read  = pipe_valid_q[pipe_index(CONTROL_STAGE-1)];

  // Control line addresses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_write_addr_q <= '0;
      control_read_addr_q  <= '0;
    end else begin
      if (aligned_valid) begin
        control_write_addr_q <= next_control(control_write_addr_q);
      end
      if (control_read) begin
        control_read_addr_q <= next_control(control_read_addr_q);
      end
    end
  end

  // Control line RAM
  fd_ram_1r1w #(
      .WIDTH($bits(control_word_t)),
      .DEPTH(CONTROL_DEPTH)
  ) u_control_line (
      .clk         (clk),
      .write_enable(aligned_valid),
      .write_addr  (control_write_addr_q),
      .write_data  (control_word_t'{copy: aligned.copy, payload: payload}),
      .read_enable (control_read),
      .read_addr   (control_read_addr_q),
      .read_data   (control_data)
  );

  // Gains and level products

  // LLR gains
  for (genvar polarization = 0; polarization < 2; polarization++) begin : g_gain
    fd_demapper_gain u_gain (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (control_valid),
        .in_position(noise_position[polarization]),
        .in_mantissa(noise_mantissa[polarization]),
        .in_copy    (control_data.copy),
        .gain       (lane_gain[polarization]),
        .level      (lane_level[polarization])
    );
  end

  // Payload ranks
  logic [LANES-1:0][RANK_W-1:0] rank_skip;
  logic [RANK_W-1:0] rank_count;

  fd_demapper_rank u_rank (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (control_valid),
      .in_keep  (control_data.payload),
      .out_skip (rank_skip),
      .out_count(rank_count)
  );

  // Symbol line to LLR stage
  typedef struct packed {
    logic [LANES-1:0] epoch;
    logic drop;
    logic flush;
    logic unlocked;
    logic commit_done;
    logic [LANES-1:0] damaged;
    logic [LANES-1:0] start;
    logic [LANES-1:0] payload;
    copy_fields_t [COPIES-1:0] copy;
  } side_t;

  // Symbol line words
  typedef struct packed {
    symbol_block_t block;
    side_t side;
  } line_word_t;

  // Symbol line
  logic line_read;
  line_addr_t write_addr_q;
  line_addr_t read_addr_q;
  line_word_t line_write;
  line_word_t line_data;
  side_shared_t side_shared_q[SIDE_STAGES+1];

  // Symbol line addresses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q <= '0;
      read_addr_q  <= '0;
    end else begin
      if (aligned_valid) begin
        write_addr_q <= next_line(write_addr_q);
      end
      if (line_read) begin
        read_addr_q <= next_line(read_addr_q);
      end
    end
  end

  assign line_read = pipe_valid_q[pipe_index(SYMBOL_STAGE-1)];

  // Symbol line write word
  assign line_write = '{
          block: aligned_block,
          side: '{
              epoch: aligned_epoch,
              drop: aligned.drop,
              flush: aligned.flush,
              unlocked: !aligned.lock,
              commit_done: aligned.commit_done,
              damaged: aligned_damaged,
              start: aligned_start & payload,
              payload: payload,
              copy: aligned.copy
          }
      };

  // Symbol line RAM
  fd_ram_1r1w #(
      .WIDTH($bits(line_word_t)),
      .DEPTH(LINE_DEPTH)
  ) u_line (
      .clk         (clk),
      .write_enable(aligned_valid),
      .write_addr  (write_addr_q),
      .write_data  (line_write),
      .read_enable (line_read),
      .read_addr   (read_addr_q),
      .read_data   (line_data)
  );

  // Shared side pipeline
  assign side_shared_q[0] = '{
          drop: line_data.side.drop,
          flush: line_data.side.flush,
          unlocked: line_data.side.unlocked,
          commit_done: line_data.side.commit_done,
          count: rank_count
      };

  always_ff @(posedge clk) begin
    for (int stage = 1; stage <= SIDE_STAGES; stage++) begin
      if (pipe_valid_q[pipe_index(SYMBOL_STAGE+stage-1)]) begin
        side_shared_q[stage] <= side_shared_q[stage-1];
      end
    end
  end

  // Lane side per group
  for (genvar group = 0; group < GROUPS; group++) begin : g_side
    logic [SIDE_STAGES-1:0] valid_replica_q;
    side_lane_t [GROUP_LANES-1:0] lane_in;
    side_lane_t [GROUP_LANES-1:0] lane_q[1:SIDE_STAGES];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_replica_q <= '0;
      end else begin
        valid_replica_q <= {valid_replica_q[SIDE_STAGES-2:0], line_read};
      end
    end

    always_comb begin
      for (int slot = 0; slot < GROUP_LANES; slot++) begin
        logic copy;
        logic [1:0] format;
        cplx_t symbol_x;
        cplx_t symbol_y;
        copy = line_data.side.epoch[group*GROUP_LANES+slot];
        format = line_data.side.copy[copy].format;
        symbol_x = line_data.block.x[group*GROUP_LANES+slot];
        symbol_y = line_data.block.y[group*GROUP_LANES+slot];
        lane_in[slot] = '{
            damaged: line_data.side.damaged[group*GROUP_LANES+slot],
            start: line_data.side.start[group*GROUP_LANES+slot],
            payload: line_data.side.payload[group*GROUP_LANES+slot],
            blind: line_data.side.copy[copy].blind,
            format: (format == 2'd3) ? 2'(FMT_QPSK) : format,
            quadrant_x: quadrant_of(symbol_x.re < 0, symbol_x.im < 0),
            quadrant_y: quadrant_of(symbol_y.re < 0, symbol_y.im < 0),
            skip: rank_skip[group*GROUP_LANES+slot]
        };
      end
    end

    always_ff @(posedge clk) begin
      if (valid_replica_q[0]) begin
        lane_q[1] <= lane_in;
      end
      for (int stage = 2; stage <= SIDE_STAGES; stage++) begin
        if (valid_replica_q[stage-1]) begin
          lane_q[stage] <= lane_q[stage-1];
        end
      end
    end

    assign lane_valid[group] = valid_replica_q;
    assign llr_lane[group*GROUP_LANES+:GROUP_LANES] = lane_q[SIDE_STAGES];
  end


  // Lane inputs from the symbol line
  assign lane_block = line_data.block;
  assign lane_copy  = line_data.side.epoch;

  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      lane_format[copy] = line_data.side.copy[copy].format;
    end
  end

  // LLR stage valid and block fields
  assign llr_valid  = pipe_valid_q[pipe_index(LLR_STAGE)];
  assign llr_shared = side_shared_q[SIDE_STAGES];

  // Commit done is raised when the first block of the new copy leaves the LLR stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_done <= 1'b0;
    end else begin
      commit_done <= pipe_valid_q[pipe_index(LLR_STAGE-1)] &&
          side_shared_q[SIDE_STAGES-1].commit_done;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The noise pipelines run in step with the block, which the checker asserts.
  logic unused_valids;
  assign unused_valids = noise_valid[0] ^ noise_valid[1];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
