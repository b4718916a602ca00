// =============================================================================
// ib_demap_snr_avg.sv : sliding sums over the last SNR windows
// =============================================================================

module ib_demap_snr_avg
  import ib_pkg::*;
#(
  parameter int NWIN    = 4,
  parameter int K       = 3136,
  parameter int W_IN    = 30,
  parameter int W_OUT   = 32,
  parameter int W_COUNT = 14
) (
  input logic i_clk,
  input logic i_rst_n,

  // Restart per polarization, and the sums of one complete window
  input logic [NPOL-1:0]           i_restart,
  input logic                      i_load,
  input logic [NPOL-1:0][W_IN-1:0] i_err,
  input logic [NPOL-1:0][W_IN-1:0] i_sig,
  input logic [NPOL-1:0][W_IN-1:0] i_corr,

  // Sums over the last NWIN windows since the restart, and their symbols
  output logic [NPOL-1:0][  W_OUT-1:0] o_err,
  output logic [NPOL-1:0][  W_OUT-1:0] o_sig,
  output logic [NPOL-1:0][  W_OUT-1:0] o_corr,
  output logic [NPOL-1:0][W_COUNT-1:0] o_count
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int AVG_K = NWIN * K;

  localparam logic [W_COUNT-1:0] COUNT_STEP = W_COUNT'(K);
  localparam logic [W_COUNT-1:0] COUNT_FULL = W_COUNT'(AVG_K);

  typedef logic [W_IN-1:0] window_t;
  typedef logic [W_OUT-1:0] sum_t;

  // ---------------------------------------------------------------------------
  // Window history
  // ---------------------------------------------------------------------------
  // Entry 0 holds the latest window and entry NWIN - 1 the one that leaves
  // the sums with the next load. The entries are data and need no reset,
  // because the count gates the oldest one until it has been written.
  window_t [NWIN-1:0][NPOL-1:0] history_err_r;
  window_t [NWIN-1:0][NPOL-1:0] history_sig_r;
  window_t [NWIN-1:0][NPOL-1:0] history_corr_r;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      history_err_r[0]  <= i_err;
      history_sig_r[0]  <= i_sig;
      history_corr_r[0] <= i_corr;
      for (int w = 1; w < NWIN; w++) begin
        history_err_r[w]  <= history_err_r[w-1];
        history_sig_r[w]  <= history_sig_r[w-1];
        history_corr_r[w] <= history_corr_r[w-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Running sums
  // ---------------------------------------------------------------------------
  // The window that leaves with the next load is taken off a copy of the sums
  // two clocks after each load, so a load adds one term only. Loads come a
  // window of 16 words apart, so the copy is always ready in time.
  //
  // A restart wins over a load in the same clock and drops that window. It
  // also clears the copy and the full flag, so a copy taken from the old sums
  // in the two clocks after it is never subtracted from the new ones.
  typedef logic [W_COUNT-1:0] count_t;

  logic    [NPOL-1:0] full;
  logic    [     1:0] load_r;
  logic    [NPOL-1:0] full_r;
  window_t [NPOL-1:0] leave_err;
  window_t [NPOL-1:0] leave_sig;
  window_t [NPOL-1:0] leave_corr;
  sum_t    [NPOL-1:0] err_r;
  sum_t    [NPOL-1:0] sig_r;
  sum_t    [NPOL-1:0] corr_r;
  sum_t    [NPOL-1:0] base_err_r;
  sum_t    [NPOL-1:0] base_sig_r;
  sum_t    [NPOL-1:0] base_corr_r;
  count_t  [NPOL-1:0] count_r;

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      full[p] = (count_r[p] == COUNT_FULL);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r   <= '0;
      sig_r   <= '0;
      corr_r  <= '0;
      count_r <= '0;
    end else begin
      for (int p = 0; p < NPOL; p++) begin
        if (i_restart[p]) begin
          err_r[p]   <= '0;
          sig_r[p]   <= '0;
          corr_r[p]  <= '0;
          count_r[p] <= '0;
        end else if (i_load) begin
          err_r[p]  <= base_err_r[p] + sum_t'(i_err[p]);
          sig_r[p]  <= base_sig_r[p] + sum_t'(i_sig[p]);
          corr_r[p] <= base_corr_r[p] + sum_t'(i_corr[p]);
          if (!full[p]) begin
            count_r[p] <= count_r[p] + COUNT_STEP;
          end
        end
      end
    end
  end

  // Leaving window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r <= '0;
      full_r <= '0;
    end else begin
      load_r <= {load_r[0], i_load};
      for (int p = 0; p < NPOL; p++) begin
        if (i_restart[p]) begin
          full_r[p] <= 1'b0;
        end else if (load_r[0]) begin
          full_r[p] <= full[p];
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      leave_err[p]  = full_r[p] ? history_err_r[NWIN-1][p] : '0;
      leave_sig[p]  = full_r[p] ? history_sig_r[NWIN-1][p] : '0;
      leave_corr[p] = full_r[p] ? history_corr_r[NWIN-1][p] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_err_r  <= '0;
      base_sig_r  <= '0;
      base_corr_r <= '0;
    end else begin
      for (int p = 0; p < NPOL; p++) begin
        if (i_restart[p]) begin
          base_err_r[p]  <= '0;
          base_sig_r[p]  <= '0;
          base_corr_r[p] <= '0;
        end else if (load_r[1]) begin
          base_err_r[p]  <= err_r[p] - sum_t'(leave_err[p]);
          base_sig_r[p]  <= sig_r[p] - sum_t'(leave_sig[p]);
          base_corr_r[p] <= corr_r[p] - sum_t'(leave_corr[p]);
        end
      end
    end
  end

  assign o_err   = err_r;
  assign o_sig   = sig_r;
  assign o_corr  = corr_r;
  assign o_count = count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (NWIN < 1 || AVG_K >= (1 << W_COUNT) || W_OUT < W_IN) begin : g_width_check
    $error("sliding SNR sums do not fit their widths");
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // The sums and the count move only with a window or a restart
  a_hold :
  assert property ($past(
      i_rst_n
  ) && !$past(
      i_load
  ) && !$past(
      |i_restart
  ) |-> $stable(
      err_r
  ) && $stable(
      sig_r
  ) && $stable(
      corr_r
  ) && $stable(
      count_r
  ));

  // The copy without the leaving window is ready before the next load
  a_load_apart :
  assert property (i_load |=> !i_load ##1 !i_load);

  for (genvar p = 0; p < NPOL; p++) begin : g_sum_check
    // A restart empties the sums, even with a window in the same clock
    a_restart :
    assert property (i_restart[p] |=> err_r[p] == '0 && sig_r[p] == '0 && corr_r[p] == '0 && count_r[p] == '0);

    // The count steps by one window up to the full average and stays there
    a_count_step :
    assert property (i_load && !i_restart[p] |=> count_r[p] == ($past(
        full[p]
    ) ? COUNT_FULL : $past(
        count_r[p]
    ) + COUNT_STEP));

    a_count_range :
    assert property (count_r[p] <= COUNT_FULL);

    // Empty sums hold no window
    a_empty :
    assert property (count_r[p] == '0 |-> err_r[p] == '0 && sig_r[p] == '0 && corr_r[p] == '0);

    // A sum never goes below the window that has just entered, so it never wraps
    a_no_wrap :
    assert property (i_load && !i_restart[p] |=> err_r[p] >= sum_t'($past(
        i_err[p]
    )) && sig_r[p] >= sum_t'($past(
        i_sig[p]
    )) && corr_r[p] >= sum_t'($past(
        i_corr[p]
    )));
  end
`endif

endmodule
