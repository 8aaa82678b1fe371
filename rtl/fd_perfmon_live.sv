// Live values and snapshot of the performance monitor. Every block adds its
// pilot sums and slip bits to saturating live values at one edge. A snapshot
// copies the live values and the readbacks at once, and a clear restarts the
// live values from the increment of that same edge, so no block is lost.
module fd_perfmon_live
  import fd_pkg::*;
  import fd_perfmon_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          pilot_valid,
    input  pilot_sums_t   pilot_x,
    input  pilot_sums_t   pilot_y,
    input  logic          slip_x,
    input  logic          slip_y,
    input  pm_readbacks_t readbacks,
    input  logic          regs_snapshot,
    input  logic          regs_clear,
    output pm_counts_t    live_counts,
    output pm_counts_t    snapshot_counts,
    output pm_readbacks_t snapshot_readbacks
);

  function automatic logic [ENERGY_SUM_W-1:0] add_energy(logic [ENERGY_SUM_W-1:0] value,
                                                         logic [BLOCK_ENERGY_W-1:0] increment);
    logic [ENERGY_SUM_W:0] sum;
    sum = {1'b0, value} + (ENERGY_SUM_W + 1)'(increment);
    return sum[ENERGY_SUM_W] ? '1 : sum[ENERGY_SUM_W-1:0];
  endfunction

  function automatic logic [PILOT_COUNT_W-1:0] add_count(logic [PILOT_COUNT_W-1:0] value,
                                                         logic [BLOCK_COUNT_W-1:0] increment);
    logic [PILOT_COUNT_W:0] sum;
    sum = {1'b0, value} + (PILOT_COUNT_W + 1)'(increment);
    return sum[PILOT_COUNT_W] ? '1 : sum[PILOT_COUNT_W-1:0];
  endfunction

  function automatic logic [SLIP_COUNT_W-1:0] add_slip(logic [SLIP_COUNT_W-1:0] value,
                                                       logic increment);
    return (increment && value != '1) ? value + SLIP_COUNT_W'(1) : value;
  endfunction

  function automatic pol_counts_t update(pol_counts_t counts, pilot_sums_t sums, logic slip);
    pol_counts_t updated;
    updated.signal = add_energy(counts.signal, sums.signal);
    updated.error = add_energy(counts.error, sums.error);
    updated.pilots = add_count(counts.pilots, sums.pilots);
    updated.decision_errors = add_count(counts.decision_errors, sums.decision_errors);
    updated.slips = add_slip(counts.slips, slip);
    return updated;
  endfunction

  // Live values
  pm_counts_t live_q;
  pm_counts_t live_base;
  pm_counts_t live_d;
  pilot_sums_t increment_x;
  pilot_sums_t increment_y;
  logic slip_x_increment;
  logic slip_y_increment;

  always_comb begin
    increment_x = pilot_valid ? pilot_x : '0;
    increment_y = pilot_valid ? pilot_y : '0;
    slip_x_increment = pilot_valid && slip_x;
    slip_y_increment = pilot_valid && slip_y;
    live_base = regs_clear ? '0 : live_q;
    live_d.x = update(live_base.x, increment_x, slip_x_increment);
    live_d.y = update(live_base.y, increment_y, slip_y_increment);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else if (pilot_valid || regs_clear) begin
      live_q <= live_d;
    end
  end

  // Snapshot
  pm_counts_t snapshot_q;
  pm_readbacks_t readbacks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_q  <= '0;
      readbacks_q <= '0;
    end else if (regs_snapshot) begin
      snapshot_q  <= live_q;
      readbacks_q <= readbacks;
    end
  end

  assign live_counts = live_q;
  assign snapshot_counts = snapshot_q;
  assign snapshot_readbacks = readbacks_q;

endmodule
