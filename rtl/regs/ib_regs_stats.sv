// =============================================================================
// ib_regs_stats.sv : saturating statistics counters and snapshot
// =============================================================================

module ib_regs_stats
  import ib_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  satword_t [  NSAT-1:0]             i_sat,
    input  logic     [  NSAT-1:0]             i_sat_valid,
    input  logic                              i_drop,
    input  logic     [       7:0]             i_drop_count,
    input  logic     [  NPOL-1:0]             i_slip,
    input  logic                              i_singular,
    input  logic                              i_loss,
    input  logic                              i_snap,
    input  logic                              i_clear,
    output logic     [  NSAT-1:0][W_STAT-1:0] o_sat_snap,
    output logic     [W_STAT-1:0]             o_drop_count,
    output logic     [  NPOL-1:0][W_STAT-1:0] o_slip_count,
    output logic     [W_STAT-1:0]             o_sing_count,
    output logic     [W_STAT-1:0]             o_loss_count,
    output logic                              o_sat_event
);

  localparam logic [W_STAT-1:0] STAT_MAX = '1;

  // Add without wrapping
  function automatic logic [W_STAT-1:0] add_sat(logic [W_STAT-1:0] count,
                                                logic [W_SATWORD-1:0] step);
    logic [W_STAT:0] sum;
    sum = {1'b0, count} + (W_STAT + 1)'(step);
    return sum[W_STAT] ? STAT_MAX : sum[W_STAT-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------
  // The saturation words come from every unit, so they are registered once
  // before the adders. The snapshot takes the counters' next value and CLEAR
  // drops the staged words, which keeps this stage invisible to software.
  satword_t [NSAT-1:0] sat_r;
  logic     [NSAT-1:0] sat_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_r       <= '0;
      sat_valid_r <= '0;
    end else begin
      sat_r       <= i_sat;
      sat_valid_r <= i_clear ? '0 : i_sat_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Saturation counters
  // ---------------------------------------------------------------------------
  logic [NSAT-1:0][W_STAT-1:0] sat_count_r;
  logic [NSAT-1:0][W_STAT-1:0] sat_count_sum;
  logic [NSAT-1:0][W_STAT-1:0] sat_snap_r;
  logic [NSAT-1:0]             sat_nonzero;

  always_comb begin
    for (int k = 0; k < NSAT; k++) begin
      sat_nonzero[k]   = sat_valid_r[k] && (sat_r[k] != '0);
      sat_count_sum[k] = sat_nonzero[k] ? add_sat(sat_count_r[k], sat_r[k]) : sat_count_r[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_count_r <= '0;
      sat_snap_r  <= '0;
    end else begin
      sat_count_r <= i_clear ? '0 : sat_count_sum;
      if (i_snap) sat_snap_r <= sat_count_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------
  // CLEAR wins over an event in its own clock
  logic [W_STAT-1:0]             drop_count_r;
  logic [  NPOL-1:0][W_STAT-1:0] slip_count_r;
  logic [W_STAT-1:0]             sing_count_r;
  logic [W_STAT-1:0]             loss_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      drop_count_r <= '0;
      slip_count_r <= '0;
      sing_count_r <= '0;
      loss_count_r <= '0;
    end else begin
      if (i_drop) drop_count_r <= add_sat(drop_count_r, W_SATWORD'(i_drop_count));
      for (int p = 0; p < NPOL; p++) begin
        if (i_slip[p]) slip_count_r[p] <= add_sat(slip_count_r[p], W_SATWORD'(1));
      end
      if (i_singular) sing_count_r <= add_sat(sing_count_r, W_SATWORD'(1));
      if (i_loss) loss_count_r <= add_sat(loss_count_r, W_SATWORD'(1));
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_sat_snap   = sat_snap_r;
  assign o_drop_count = drop_count_r;
  assign o_slip_count = slip_count_r;
  assign o_sing_count = sing_count_r;
  assign o_loss_count = loss_count_r;
  assign o_sat_event  = |sat_nonzero;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Counters never wrap
  for (genvar k = 0; k < NSAT; k++) begin : g_sat_check
    a_sat_monotonic :
    assert property (!i_clear |=> sat_count_r[k] >= $past(sat_count_r[k]));

    a_sat_holds_max :
    assert property (sat_count_r[k] == STAT_MAX && !i_clear |=> sat_count_r[k] == STAT_MAX);
  end

  a_drop_monotonic :
  assert property (!i_clear |=> drop_count_r >= $past(drop_count_r));

  a_sing_monotonic :
  assert property (!i_clear |=> sing_count_r >= $past(sing_count_r));

  a_snap_stable :
  assert property (!i_snap |=> $stable(sat_snap_r));

endmodule
