// =============================================================================
// ib_regs_stats.sv : statistics counters, estimates and snapshot
// =============================================================================

module ib_regs_stats
  import ib_pkg::*;
  import ib_regs_pkg::*;
(
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic                       i_dp_active_nxt,
  input  satword_t [ NSAT-1:0]       i_sat,
  input  logic     [ NSAT-1:0]       i_sat_valid,
  input  logic                       i_drop,
  input  logic     [      7:0]       i_drop_count,
  input  logic     [ NPOL-1:0]       i_slip,
  input  logic                       i_singular,
  input  logic     [ NPOL-1:0]       i_loss,
  input  logic     [ NPOL-1:0][15:0] i_err_pow,
  input  logic     [ NPOL-1:0][15:0] i_sig_pow,
  input  logic                       i_snr_valid,
  input  logic     [ NPOL-1:0][15:0] i_snr_db,
  input  logic                       i_cfo_valid,
  input  logic     [ NPOL-1:0][31:0] i_cfo_est,
  input  logic                       i_tone_valid,
  input  logic     [     31:0]       i_tone,
  input  logic     [     31:0]       i_lock_word,
  input  logic                       i_snap,
  input  logic                       i_clear,
  output logic     [ NPOL-1:0][31:0] o_cfo_est,
  output logic     [     31:0]       o_tone,
  output logic                       o_sat_event,
  output logic     [NSNAP-1:0][31:0] o_snap
);

  localparam logic [W_STAT-1:0] STAT_MAX = '1;
  localparam logic [W_STAT-1:0] LOSS_BOTH = W_STAT'(NPOL);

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
    end else begin
      sat_count_r <= i_clear ? '0 : sat_count_sum;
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

  // Both sums of LOSS_COUNT are formed from the register alone, and the
  // losses only select one, because a loss comes late in the clock, after
  // the APB write decode of the datapath reset. The second sum is taken from
  // the first so that synthesis cannot share one adder behind the select.
  logic [W_STAT-1:0]             loss_count_one;
  logic [W_STAT-1:0]             loss_count_both;

  assign loss_count_one  = add_sat(loss_count_r, W_SATWORD'(1));
  assign loss_count_both = add_sat(loss_count_one, W_SATWORD'(1));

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
      if (&i_loss) loss_count_r <= loss_count_both;
      else if (|i_loss) loss_count_r <= loss_count_one;
    end
  end

  // ---------------------------------------------------------------------------
  // Estimates
  // ---------------------------------------------------------------------------
  // The last estimate of each kind is held on the register side and follows
  // the datapath reset, not CLEAR
  logic [NPOL-1:0][15:0] snr_est_r;
  logic [NPOL-1:0][31:0] cfo_est_r;
  logic [    31:0]       tone_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_dp_active_nxt) begin
      snr_est_r <= '0;
      cfo_est_r <= '0;
      tone_r    <= '0;
    end else begin
      if (i_snr_valid) snr_est_r <= i_snr_db;
      if (i_cfo_valid) cfo_est_r <= i_cfo_est;
      if (i_tone_valid) tone_r <= i_tone;
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot
  // ---------------------------------------------------------------------------
  // Every statistic is copied in one clock, with the value it holds in that
  // clock. The saturation counters take the staged words as well, since
  // those were presented before the clock of the snapshot.
  logic [NSNAP-1:0][31:0] live;
  logic [NSNAP-1:0][31:0] snap_r;

  always_comb begin
    live             = '0;
    live[SN_SNR_X]   = {i_sig_pow[int'(POL_X)], i_err_pow[int'(POL_X)]};
    live[SN_SNR_Y]   = {i_sig_pow[int'(POL_Y)], i_err_pow[int'(POL_Y)]};
    live[SN_SLIP_X]  = slip_count_r[int'(POL_X)];
    live[SN_SLIP_Y]  = slip_count_r[int'(POL_Y)];
    live[SN_SING]    = sing_count_r;
    live[SN_DROP]    = drop_count_r;
    live[SN_LOSS]    = loss_count_r;
    live[SN_SNR_EST] = {snr_est_r[int'(POL_Y)], snr_est_r[int'(POL_X)]};
    live[SN_CFO_X]   = cfo_est_r[int'(POL_X)];
    live[SN_CFO_Y]   = cfo_est_r[int'(POL_Y)];
    live[SN_LOCK]    = i_lock_word;
    for (int k = 0; k < NSAT; k++) live[SN_SAT+k] = sat_count_sum[k];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_r <= '0;
    end else if (i_snap) begin
      snap_r <= live;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_cfo_est   = cfo_est_r;
  assign o_tone      = tone_r;
  assign o_sat_event = |sat_nonzero;
  assign o_snap      = snap_r;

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
  assert property (!i_snap |=> $stable(snap_r));

  a_loss_step :
  assert property (!i_clear && loss_count_r < STAT_MAX - LOSS_BOTH |=> loss_count_r - $past(
      loss_count_r
  ) <= LOSS_BOTH);

endmodule
