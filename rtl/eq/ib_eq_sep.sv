// =============================================================================
// ib_eq_sep.sv : separation level from the output power covariance
// =============================================================================

module ib_eq_sep
  import ib_pkg::*;
#(
  parameter int NGRAD     = 4,
  parameter int AVG_SHIFT = 8
) (
  input logic i_clk,
  input logic i_rst_n,

  // Stage loads of the words in flight, t_k + 8 to t_k + 10
  input logic [2:0] i_load,

  // Squared output magnitudes of the gradient lanes
  input logic [2*W_SYM-1:0] i_power[NGRAD][NPOL],

  // Clear the averages, add the word at t_k + 11
  input logic i_clear,
  input logic i_add,

  // Separation level, held low in the clock after a mask
  input  logic [15:0] i_threshold,
  input  logic        i_mask,
  output logic        o_sep
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int Q_SHIFT = SYM_POWER_SHIFT + 4;  // 16 per squared level unit
  localparam int W_Q = 2 * W_SYM - 1 - Q_SHIFT;
  localparam int W_Z = 2 * W_Q;
  localparam int GROUP = 8;
  localparam int NGROUP = (NGRAD + GROUP - 1) / GROUP;
  localparam int W_QSUM = W_Q + 3;  // eight lanes
  localparam int W_ZSUM = W_Z + $clog2(NGRAD) + 1;
  localparam int W_MEAN = 16;
  localparam int W_ZMEAN = W_ZSUM;
  localparam int W_AX = W_MEAN + AVG_SHIFT;
  localparam int W_AZ = W_ZMEAN + AVG_SHIFT;
  localparam int W_PROD = 2 * W_MEAN;
  localparam int W_DIFF = W_PROD + 2;
  localparam int W_LIMIT = W_PROD + 16;
  localparam int WORDS = 1 << AVG_SHIFT;
  localparam int W_COUNT = AVG_SHIFT + 1;

  localparam longint Q_MAX = longint'(NGRAD) * ((longint'(1) << W_Q) - 1);
  localparam longint Z_MAX = longint'(NGRAD) * Q_MAX * ((longint'(1) << W_Q) - 1);

  if (Q_MAX >= (longint'(1) << W_MEAN) || NGROUP > 4 || Z_MAX >= (longint'(1) << (W_DIFF - 1))) begin : g_width_check
    $error("separation sums do not fit their widths");
  end

  // ---------------------------------------------------------------------------
  // Lane powers and products, t_k + 8
  // ---------------------------------------------------------------------------
  logic [W_Q-1:0] q_r[        NPOL] [NGROUP*GROUP];
  logic [W_Z-1:0] z_r[NGROUP*GROUP];

  // Both parts at the negative limit give p = 2^(2 W_SYM - 1), one past the
  // range of q, so q saturates instead of wrapping to zero
  function automatic logic [W_Q-1:0] clip_q(input logic [2*W_SYM-1:0] power);
    logic [2*W_SYM-1:0] shifted;
    shifted = power >> Q_SHIFT;
    return (shifted > (2 * W_SYM)'((1 << W_Q) - 1)) ? '1 : W_Q'(shifted);
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_load[0]) begin
      for (int g = 0; g < NGROUP * GROUP; g++) begin
        q_r[0][g] <= '0;
        q_r[1][g] <= '0;
        z_r[g]    <= '0;
      end
      for (int g = 0; g < NGRAD; g++) begin
        q_r[0][g] <= clip_q(i_power[g][0]);
        q_r[1][g] <= clip_q(i_power[g][1]);
        z_r[g]    <= W_Z'(clip_q(i_power[g][0])) * W_Z'(clip_q(i_power[g][1]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane sums, t_k + 9 and t_k + 10
  // ---------------------------------------------------------------------------
  logic [W_QSUM-1:0] q_group_nxt[NPOL] [4];
  logic [W_ZSUM-1:0] z_group_nxt[   4];
  logic [W_QSUM-1:0] q_group_r  [NPOL] [4];
  logic [W_ZSUM-1:0] z_group_r  [   4];
  logic [W_MEAN-1:0] q_word_r   [NPOL];
  logic [W_ZSUM-1:0] z_word_r;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      q_group_nxt[0][b] = '0;
      q_group_nxt[1][b] = '0;
      z_group_nxt[b]    = '0;
    end
    for (int b = 0; b < NGROUP; b++) begin
      for (int j = 0; j < GROUP; j++) begin
        q_group_nxt[0][b] = q_group_nxt[0][b] + W_QSUM'(q_r[0][GROUP*b+j]);
        q_group_nxt[1][b] = q_group_nxt[1][b] + W_QSUM'(q_r[1][GROUP*b+j]);
        z_group_nxt[b]    = z_group_nxt[b] + W_ZSUM'(z_r[GROUP*b+j]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load[1]) begin
      q_group_r <= q_group_nxt;
      z_group_r <= z_group_nxt;
    end
    if (i_load[2]) begin
      for (int p = 0; p < NPOL; p++) begin
        q_word_r[p] <= (W_MEAN'(q_group_r[p][0]) + W_MEAN'(q_group_r[p][1]))
                     + (W_MEAN'(q_group_r[p][2]) + W_MEAN'(q_group_r[p][3]));
      end
      z_word_r <= (z_group_r[0] + z_group_r[1]) + (z_group_r[2] + z_group_r[3]);
    end
  end

  // ---------------------------------------------------------------------------
  // Averages, t_k + 11
  // ---------------------------------------------------------------------------
  // The first WORDS words are summed and later words run the recursion, so
  // the averages need no start value and all three stay on one scale.
  logic [   W_AX-1:0] q_acc_r [NPOL];
  logic [   W_AZ-1:0] z_acc_r;
  logic [W_COUNT-1:0] count_r;
  logic               full;

  assign full = (count_r == W_COUNT'(WORDS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      q_acc_r[0] <= '0;
      q_acc_r[1] <= '0;
      z_acc_r    <= '0;
      count_r    <= '0;
    end else if (i_add) begin
      for (int p = 0; p < NPOL; p++) begin
        q_acc_r[p] <= q_acc_r[p] + W_AX'(q_word_r[p])
                    - (full ? W_AX'(q_acc_r[p] >> AVG_SHIFT) : W_AX'(0));
      end
      z_acc_r <= z_acc_r + W_AZ'(z_word_r) - (full ? W_AZ'(z_acc_r >> AVG_SHIFT) : W_AZ'(0));
      if (!full) begin
        count_r <= count_r + W_COUNT'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test, four stages
  // ---------------------------------------------------------------------------
  // SEP P is formed from two 16 x 16 products, one per half of P, so the test
  // is exact at every power.
  logic        [ W_PROD-1:0] product_r;
  logic signed [ W_DIFF-1:0] scaled_r;
  logic signed [ W_DIFF-1:0] diff;
  logic        [ W_DIFF-1:0] magnitude_r  [2];
  logic        [ W_PROD-1:0] limit_low_r;
  logic        [ W_PROD-1:0] limit_high_r;
  logic        [W_LIMIT-1:0] limit_r;
  logic        [        2:0] full_r;
  logic                      sep_r;

  always_ff @(posedge i_clk) begin
    product_r <= W_PROD'(q_acc_r[0] >> AVG_SHIFT) * W_PROD'(q_acc_r[1] >> AVG_SHIFT);
    scaled_r  <= W_DIFF'(W_DIFF'(NGRAD) * W_DIFF'(z_acc_r >> AVG_SHIFT));
  end

  assign diff = scaled_r - W_DIFF'(product_r);

  always_ff @(posedge i_clk) begin
    magnitude_r[0] <= (diff < 0) ? W_DIFF'(-diff) : W_DIFF'(diff);
    limit_low_r    <= W_PROD'(i_threshold) * W_PROD'(product_r[W_MEAN-1:0]);
    limit_high_r   <= W_PROD'(i_threshold) * W_PROD'(product_r[W_PROD-1:W_MEAN]);
    magnitude_r[1] <= magnitude_r[0];
    limit_r        <= W_LIMIT'(limit_low_r) + (W_LIMIT'(limit_high_r) << W_MEAN);
  end

  // A clear also empties the test stages, because they still hold the
  // averages from before it and would report them for three more clocks.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      full_r <= '0;
      sep_r  <= 1'b0;
    end else begin
      full_r <= {full_r[1:0], full};
      sep_r  <= full_r[2] && !i_mask && ((W_LIMIT + 2)'(magnitude_r[1]) << 15) < (W_LIMIT + 2)'(limit_r);
    end
  end

  assign o_sep = sep_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= W_COUNT'(WORDS));

  // A word power of at most twice the full-scale square keeps every mean
  // inside its field
  a_mean_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (q_acc_r[0] >> AVG_SHIFT) < (W_AX'(1) << W_MEAN) && (q_acc_r[1] >> AVG_SHIFT) < (W_AX'(1) << W_MEAN));

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_sep));

  // The level stays low from a clear until the averages are full again
  a_clear_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> !o_sep);
`endif

endmodule
