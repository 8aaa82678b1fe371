// Configuration copy of a unit. The copies either follow the active
// configuration while the unit is held in reset, or reset to RESET_CFG and
// load the active configuration in the first cycle after reset. A marked
// block loads the copy its index selects. With one copy the index is ignored.
module fd_cfg_copy #(
    parameter  int               WIDTH           = 8,
    parameter  int               COPIES          = 1,
    parameter  bit               FOLLOW_IN_RESET = 1'b1,
    parameter  logic [WIDTH-1:0] RESET_CFG       = '0,
    localparam int               INDEX_W         = (COPIES > 1) ? $clog2(COPIES) : 1
) (
    input  logic                          clk,
    // The reset is released synchronously, so its level is safe to sample
    // as a load enable.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          load,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [INDEX_W-1:0]            load_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  WIDTH-1:0]            active_cfg,
    output logic [ COPIES-1:0][WIDTH-1:0] copy_cfg
);

  if (FOLLOW_IN_RESET) begin : g_follow
    // Copy registers
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        copy_cfg <= {COPIES{active_cfg}};
      end else if (load) begin
        if (COPIES == 1) begin
          copy_cfg[0] <= active_cfg;
        end else begin
          copy_cfg[load_index] <= active_cfg;
        end
      end
    end
  end else begin : g_reset
    logic reload_q;

    // First cycle after reset
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reload_q <= 1'b1;
      end else begin
        reload_q <= 1'b0;
      end
    end

    // Copy registers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        copy_cfg <= {COPIES{RESET_CFG}};
      end else if (reload_q) begin
        copy_cfg <= {COPIES{active_cfg}};
      end else if (load) begin
        if (COPIES == 1) begin
          copy_cfg[0] <= active_cfg;
        end else begin
          copy_cfg[load_index] <= active_cfg;
        end
      end
    end
  end

endmodule
