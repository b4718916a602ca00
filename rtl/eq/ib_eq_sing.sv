// =============================================================================
// ib_eq_sing.sv : lag-range cross-correlation test of the tap rows
// =============================================================================

module ib_eq_sing
  import ib_pkg::*;
#(
  parameter int TAPS = 15
) (
  input logic i_clk,
  input logic i_rst_n,

  // Copy the taps and start the lag sequence
  input logic i_start,

  input logic [ 1:0][W_TAP-1:0] i_taps     [2*NPOL][TAPS],
  input logic [15:0]            i_threshold,

  // Result of a check, one clock, 8 + TAPS clocks after its start
  output logic o_singular
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int NSUM = 4;  // C re, C im, Ex, Ey
  localparam int NLEAF = 4 * TAPS + 1;  // with the rounding leaf
  localparam int GROUP = 8;
  localparam int NGROUP = (NLEAF + GROUP - 1) / GROUP;
  localparam int NBLOCK = (NGROUP + GROUP - 1) / GROUP;
  localparam int W_PROD = 2 * W_TAP;
  localparam int W_SUM = W_PROD + $clog2(NLEAF) + 1;
  localparam int W_ROW = W_SUM - 14;  // after the rounding shift
  localparam int W_SQ = 2 * W_ROW;
  localparam int W_SCALE = W_ROW + 17;

  localparam int SUM_RE = 0;
  localparam int SUM_IM = 1;
  localparam int SUM_EX = 2;
  localparam int SUM_EY = 3;

  localparam int LAGS = TAPS;  // lags -SIDE to SIDE
  localparam int SIDE = (TAPS - 1) / 2;
  localparam int PADDED = TAPS + 2 * SIDE;
  localparam int W_LAG = $clog2(LAGS + 1);
  localparam int NSTEP = 7;  // product to comparison

  localparam logic signed [W_SUM-1:0] HALF_ROW = W_SUM'(1) <<< 13;
  localparam logic signed [W_SCALE-1:0] HALF_SCALE = W_SCALE'(1) <<< 14;

  typedef logic signed [W_PROD-1:0] prod_t;
  typedef logic signed [W_SUM-1:0] sum_t;
  typedef logic [1:0][W_TAP-1:0] tap_t;

  if (NBLOCK > GROUP) begin : g_tree_check
    $error("singularity adder tree too deep");
  end

  function automatic prod_t mul(input logic [W_TAP-1:0] a, input logic [W_TAP-1:0] b);
    return W_PROD'($signed(a)) * W_PROD'($signed(b));
  endfunction

  // ---------------------------------------------------------------------------
  // Tap copy and lag sequence
  // ---------------------------------------------------------------------------
  // The padded Y row moves down one place per clock, so entry t of it holds
  // wy(t + l) for lag l = step - SIDE.
  tap_t             x_row_r     [NPOL][  TAPS];
  tap_t             y_row_r     [NPOL][  TAPS];
  tap_t             y_lag_r     [NPOL][PADDED];
  logic [W_LAG-1:0] lags_left_r;
  logic [NSTEP-1:0] valid_r;
  logic [NSTEP-1:0] first_r;
  logic [NSTEP-1:0] last_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      for (int k = 0; k < NPOL; k++) begin
        for (int j = 0; j < PADDED; j++) begin
          y_lag_r[k][j] <= '0;
        end
        for (int t = 0; t < TAPS; t++) begin
          x_row_r[k][t]      <= i_taps[k][t];
          y_row_r[k][t]      <= i_taps[k+2][t];
          y_lag_r[k][SIDE+t] <= i_taps[k+2][t];
        end
      end
    end else if (lags_left_r != '0) begin
      for (int k = 0; k < NPOL; k++) begin
        for (int j = 0; j < PADDED - 1; j++) begin
          y_lag_r[k][j] <= y_lag_r[k][j+1];
        end
        y_lag_r[k][PADDED-1] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lags_left_r <= '0;
      valid_r     <= '0;
      first_r     <= '0;
      last_r      <= '0;
    end else begin
      if (i_start) begin
        lags_left_r <= W_LAG'(LAGS);
      end else if (lags_left_r != '0) begin
        lags_left_r <= lags_left_r - W_LAG'(1);
      end
      valid_r <= {valid_r[NSTEP-2:0], lags_left_r != '0};
      first_r <= {first_r[NSTEP-2:0], lags_left_r == W_LAG'(LAGS)};
      last_r  <= {last_r[NSTEP-2:0], lags_left_r == W_LAG'(1)};
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  // Row pairs (xx, yx) and (xy, yy) give wx conj(wy), and each filter gives
  // its |w|^2. The one negated product cannot overflow, because its factors
  // are 16 bits and it is formed in 32.
  prod_t prod_nxt[NSUM][NLEAF-1];
  prod_t prod_r  [NSUM][NLEAF-1];

  always_comb begin
    for (int t = 0; t < TAPS; t++) begin
      for (int k = 0; k < NPOL; k++) begin
        prod_nxt[SUM_RE][4*t+2*k]   = mul(x_row_r[k][t][0], y_lag_r[k][t][0]);
        prod_nxt[SUM_RE][4*t+2*k+1] = mul(x_row_r[k][t][1], y_lag_r[k][t][1]);
        prod_nxt[SUM_IM][4*t+2*k]   = mul(x_row_r[k][t][1], y_lag_r[k][t][0]);
        prod_nxt[SUM_IM][4*t+2*k+1] = -mul(x_row_r[k][t][0], y_lag_r[k][t][1]);
        prod_nxt[SUM_EX][4*t+2*k]   = mul(x_row_r[k][t][0], x_row_r[k][t][0]);
        prod_nxt[SUM_EX][4*t+2*k+1] = mul(x_row_r[k][t][1], x_row_r[k][t][1]);
        prod_nxt[SUM_EY][4*t+2*k]   = mul(y_row_r[k][t][0], y_row_r[k][t][0]);
        prod_nxt[SUM_EY][4*t+2*k+1] = mul(y_row_r[k][t][1], y_row_r[k][t][1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (lags_left_r != '0) begin
      prod_r <= prod_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Sums, three adder levels per stage
  // ---------------------------------------------------------------------------
  sum_t leaf     [NSUM] [NGROUP*GROUP];
  sum_t group_nxt[NSUM] [NBLOCK*GROUP];
  sum_t group_r  [NSUM] [NBLOCK*GROUP];
  sum_t block_nxt[NSUM] [      NBLOCK];
  sum_t block_r  [NSUM] [      NBLOCK];
  sum_t total    [NSUM];

  always_comb begin
    for (int q = 0; q < NSUM; q++) begin
      for (int j = 0; j < NGROUP * GROUP; j++) begin
        leaf[q][j] = '0;
      end
      for (int j = 0; j < NLEAF - 1; j++) begin
        leaf[q][j] = W_SUM'(prod_r[q][j]);
      end
      leaf[q][NLEAF-1] = HALF_ROW;
      for (int g = NGROUP; g < NBLOCK * GROUP; g++) begin
        group_nxt[q][g] = '0;
      end
      for (int g = 0; g < NGROUP; g++) begin
        group_nxt[q][g] = ((leaf[q][GROUP*g+0] + leaf[q][GROUP*g+1])
                         + (leaf[q][GROUP*g+2] + leaf[q][GROUP*g+3]))
                        + ((leaf[q][GROUP*g+4] + leaf[q][GROUP*g+5])
                         + (leaf[q][GROUP*g+6] + leaf[q][GROUP*g+7]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      group_r <= group_nxt;
    end
  end

  always_comb begin
    for (int q = 0; q < NSUM; q++) begin
      for (int b = 0; b < NBLOCK; b++) begin
        block_nxt[q][b] = ((group_r[q][GROUP*b+0] + group_r[q][GROUP*b+1])
                         + (group_r[q][GROUP*b+2] + group_r[q][GROUP*b+3]))
                        + ((group_r[q][GROUP*b+4] + group_r[q][GROUP*b+5])
                         + (group_r[q][GROUP*b+6] + group_r[q][GROUP*b+7]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      block_r <= block_nxt;
    end
  end

  logic signed [W_ROW-1:0] row_nxt[NSUM];
  logic signed [W_ROW-1:0] row_r  [NSUM];

  always_comb begin
    for (int q = 0; q < NSUM; q++) begin
      total[q] = '0;
      for (int b = 0; b < NBLOCK; b++) begin
        total[q] = total[q] + block_r[q][b];
      end
      row_nxt[q] = W_ROW'(total[q] >>> 14);
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      row_r <= row_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Squared correlation against the scaled energies
  // ---------------------------------------------------------------------------
  logic        [   W_SQ-1:0] square_r[2];
  logic signed [W_SCALE-1:0] scale_r [2];
  logic        [     W_SQ:0] left_r  [2];
  logic        [  W_ROW-1:0] energy_r[2];
  logic        [2*W_ROW-1:0] right_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      square_r[0] <= W_SQ'(W_SQ'(row_r[SUM_RE]) * W_SQ'(row_r[SUM_RE]));
      square_r[1] <= W_SQ'(W_SQ'(row_r[SUM_IM]) * W_SQ'(row_r[SUM_IM]));
      scale_r[0]  <= W_SCALE'($signed({1'b0, i_threshold})) * W_SCALE'(row_r[SUM_EX]) + HALF_SCALE;
      scale_r[1]  <= W_SCALE'($signed({1'b0, i_threshold})) * W_SCALE'(row_r[SUM_EY]) + HALF_SCALE;
    end
    if (valid_r[4]) begin
      left_r[0]   <= (W_SQ + 1)'(square_r[0]) + (W_SQ + 1)'(square_r[1]);
      energy_r[0] <= W_ROW'(scale_r[0] >>> 15);
      energy_r[1] <= W_ROW'(scale_r[1] >>> 15);
    end
    if (valid_r[5]) begin
      left_r[1] <= left_r[0];
      right_r   <= (2 * W_ROW)'(energy_r[0]) * (2 * W_ROW)'(energy_r[1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Comparison and result over the lags
  // ---------------------------------------------------------------------------
  logic hit_r;
  logic found_r;
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r   <= 1'b0;
      found_r <= 1'b0;
      done_r  <= 1'b0;
    end else begin
      hit_r  <= valid_r[6] && ((W_SQ + 1)'(left_r[1]) > (W_SQ + 1)'(right_r));
      done_r <= valid_r[6] && last_r[6];
      if (valid_r[6] && first_r[6]) begin
        found_r <= 1'b0;
      end else if (hit_r) begin
        found_r <= 1'b1;
      end
    end
  end

  assign o_singular = done_r && (found_r || hit_r);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Row energies are sums of squares
  a_energy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[3] |-> row_r[SUM_EX] >= 0 && row_r[SUM_EY] >= 0);

  // The scaled energies fit the product width
  // A new check starts no earlier than the last lag product of the one before
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> lags_left_r <= W_LAG'(1));

  a_scale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[4] |-> (scale_r[0] >>> 15) < (W_SCALE'(1) <<< W_ROW)
               && (scale_r[1] >>> 15) < (W_SCALE'(1) <<< W_ROW));
`endif

endmodule
