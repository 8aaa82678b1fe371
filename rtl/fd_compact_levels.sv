// Levels of a log-depth compaction network. At each level an item moves down
// by 2^level when its move distance has that bit set, and a kept item above
// wins over the one in place. Items are {keep, move, data}, with keep on top.
module fd_compact_levels #(
    parameter  int ITEMS       = 8,
    parameter  int MOVE_W      = 3,
    parameter  int WIDTH       = 8,
    // Levels FIRST_LEVEL up to LAST_LEVEL - 1
    parameter  int FIRST_LEVEL = 0,
    parameter  int LAST_LEVEL  = MOVE_W,
    localparam int ITEM_W      = 1 + MOVE_W + WIDTH
) (
    input  logic [ITEMS-1:0][ITEM_W-1:0] in_items,
    output logic [ITEMS-1:0][ITEM_W-1:0] out_items
);

  // Local sizes
  localparam int STEPS = LAST_LEVEL - FIRST_LEVEL;

  // Item type
  typedef struct packed {
    logic keep;
    logic [MOVE_W-1:0] move;
    logic [WIDTH-1:0] data;
  } item_t;

  item_t [STEPS:0][ITEMS-1:0] chain;

  assign chain[0] = in_items;

  // Network levels
  for (genvar step = 0; step < STEPS; step++) begin : g_level
    localparam int LEVEL = FIRST_LEVEL + step;
    localparam int DISTANCE = 1 << LEVEL;

    for (genvar position = 0; position < ITEMS; position++) begin : g_position
      item_t stay;

      assign stay = '{
              keep: chain[step][position].keep && !chain[step][position].move[LEVEL],
              move: chain[step][position].move,
              data: chain[step][position].data
          };

      if (position + DISTANCE < ITEMS) begin : g_pull
        item_t above;

        assign above = chain[step][position+DISTANCE];
        assign chain[step+1][position] = (above.keep && above.move[LEVEL]) ? above : stay;
      end else begin : g_stay
        assign chain[step+1][position] = stay;
      end
    end
  end

  assign out_items = chain[STEPS];

endmodule
