// =============================================================================
// ib_fft.sv : fully parallel prime-factor FFT and inverse FFT
// =============================================================================

module ib_fft
  import ib_pkg::side_t;
  import ib_pkg::satword_t;
  import ib_fft_pkg::*;
#(
  parameter int N       = ib_pkg::N,
  parameter int N7      = ib_pkg::N7,
  parameter int WD      = ib_pkg::WD,
  parameter int WT      = ib_pkg::WT,
  parameter bit INVERSE = 1'b0
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic                       i_valid,
  input  logic     [N-1:0][2*WD-1:0] i_data,
  input  side_t                      i_side,
  output logic                       o_valid,
  output logic     [N-1:0][2*WD-1:0] o_data,
  output side_t                      o_side,
  output satword_t                   o_sat
);

  localparam int N2 = N / N7;
  localparam int M = $clog2(N2) / 2;
  localparam bit HAS_7 = (N7 > 1);
  localparam int LAT_7 = HAS_7 ? LAT_DFT7 : 0;
  localparam int LATENCY = fft_latency(N7, M);
  localparam int DROP_7 = ib_pkg::fft_drop(N7, INVERSE, 0);
  localparam int W_SAT = ib_pkg::W_SATWORD;

  // One count tree per stage, stage 0 being the DFT-7
  localparam int TREES = M + (HAS_7 ? 1 : 0);

  typedef logic [N-1:0][2*WD-1:0] block_t;

  // ---------------------------------------------------------------------------
  // Valid and sideband pipeline
  // ---------------------------------------------------------------------------
  // valid[d] is the valid of the word at depth d, and every register that
  // produces depth d + 1 loads on valid[d]
  logic  [LATENCY:0] valid;
  logic  [LATENCY:1] valid_r;
  side_t [LATENCY:0] side;
  side_t [LATENCY:1] side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      side_r  <= '0;
    end else begin
      valid_r <= valid[LATENCY-1:0];
      for (int d = 0; d < LATENCY; d++) begin
        if (valid[d]) side_r[d+1] <= side[d];
      end
    end
  end

  assign valid   = {valid_r, i_valid};
  assign side    = {side_r, i_side};

  assign o_valid = valid[LATENCY];
  assign o_side  = side[LATENCY];

  // ---------------------------------------------------------------------------
  // DFT-7 stage
  // ---------------------------------------------------------------------------
  block_t prime_out;

  if (HAS_7) begin : g_dft7
    logic [N2-1:0][W_LANE_COUNT-1:0] group_count;

    for (genvar g = 0; g < N2; g++) begin : g_group
      ib_fft_dft7 #(
        .WD     (WD),
        .WT     (WT),
        .INVERSE(INVERSE),
        .DROP   (DROP_7)
      ) u_dft7 (
        .i_clk   (i_clk),
        .i_enable(valid[LAT_DFT7-1:0]),
        .i_data  (i_data[7*g+:7]),
        .o_data  (prime_out[7*g+:7]),
        .o_count (group_count[g])
      );
    end
  end else begin : g_no_dft7
    assign prime_out = i_data;
  end

  // ---------------------------------------------------------------------------
  // Radix-4 sub-FFTs
  // ---------------------------------------------------------------------------
  // Sub-FFT k1 takes port n2 * N7 + k1 of the prime stage as its point n2
  logic [N7-1:0][    M:0][          N2-1:0][2*WD-1:0] point;
  logic [   M:1][N/4-1:0][W_LANE_COUNT-1:0]           lane_count;

  for (genvar k1 = 0; k1 < N7; k1++) begin : g_sub
    for (genvar n2 = 0; n2 < N2; n2++) begin : g_in
      assign point[k1][0][n2] = prime_out[n2*N7+k1];
    end

    for (genvar s = 1; s <= M; s++) begin : g_stage
      localparam int SPAN = 1 << (2 * (M - s + 1));
      localparam int DEPTH = LAT_7 + LAT_R4 * (s - 1);

      ib_fft_r4_stage #(
        .N2     (N2),
        .SPAN   (SPAN),
        .WD     (WD),
        .WT     (WT),
        .INVERSE(INVERSE)
      ) u_stage (
        .i_clk   (i_clk),
        .i_enable(valid[DEPTH+:LAT_R4]),
        .i_data  (point[k1][s-1]),
        .o_data  (point[k1][s]),
        .o_count (lane_count[s][k1*N2/4+:N2/4])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Clip count
  // ---------------------------------------------------------------------------
  // Each stage's tree adds the running count of the stage before, which is
  // delayed to meet the tree's second clock
  logic [TREES-1:0][W_SAT-1:0] stage_sum;

  for (genvar t = 0; t < TREES; t++) begin : g_tree
    localparam int STAGE = t + (HAS_7 ? 0 : 1);
    localparam int DEPTH = LAT_7 + LAT_R4 * STAGE;

    logic [W_SAT-1:0] carry;

    if (t == 0) begin : g_first
      assign carry = '0;
    end else begin : g_chain
      logic [W_SAT-1:0] carry_r;
      logic [W_SAT-1:0] carry_2r;
      always_ff @(posedge i_clk) begin
        if (valid[DEPTH-LAT_R4+LAT_COUNT]) carry_r <= g_tree[t-1].sum;
        if (valid[DEPTH-LAT_R4+LAT_COUNT+1]) carry_2r <= carry_r;
      end
      assign carry = carry_2r;
    end

    logic [W_SAT-1:0] sum;

    if (STAGE == 0) begin : g_prime
      ib_fft_count_tree #(
        .NUM (N2),
        .WIN (W_LANE_COUNT),
        .WOUT(W_SAT)
      ) u_tree (
        .i_clk   (i_clk),
        .i_enable(valid[DEPTH+:LAT_COUNT]),
        .i_count (g_dft7.group_count),
        .i_carry (carry),
        .o_sum   (sum)
      );
    end else begin : g_radix
      ib_fft_count_tree #(
        .NUM (N / 4),
        .WIN (W_LANE_COUNT),
        .WOUT(W_SAT)
      ) u_tree (
        .i_clk   (i_clk),
        .i_enable(valid[DEPTH+:LAT_COUNT]),
        .i_count (lane_count[STAGE]),
        .i_carry (carry),
        .o_sum   (sum)
      );
    end

    assign stage_sum[t] = sum;
  end

  assign o_sat = stage_sum[TREES-1];

  // ---------------------------------------------------------------------------
  // Output order
  // ---------------------------------------------------------------------------
  // Bin k is bin k mod N2 of sub-FFT k mod N7, held at its digit-reversed
  // position, and waits for the count of the last stage
  block_t natural;
  block_t natural_r;
  block_t out_r;

  for (genvar k = 0; k < N; k++) begin : g_out
    assign natural[k] = point[k%N7][M][ib_pkg::digit_rev4(k%N2, M)];
  end

  always_ff @(posedge i_clk) begin
    if (valid[LATENCY-2]) natural_r <= natural;
    if (valid[LATENCY-1]) out_r <= natural_r;
  end

  assign o_data = out_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (N7 * (1 << (2 * M)) != N || M < 2 || N2 > ib_const_pkg::TW_GRID) begin : g_bad_size
    $error("ib_fft: N must be N7 x 4^M with M >= 2 and 4^M at most the twiddle grid");
  end

  if (N7 != 1 && N7 != 7) begin : g_bad_n7
    $error("ib_fft: N7 must be 1 or 7");
  end

  if (LATENCY > ib_pkg::LAT_FFT) begin : g_bad_latency
    $error("ib_fft: latency above the budget");
  end

`ifndef SYNTHESIS
  // Reference delay line for the pipeline checks, cleared like the pipeline
  logic  [LATENCY:1] expect_valid;
  side_t [LATENCY:1] expect_side;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_valid <= '0;
    end else begin
      expect_valid <= {expect_valid[LATENCY-1:1], i_valid};
      expect_side  <= {expect_side[LATENCY-1:1], i_side};
    end
  end

  a_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == expect_valid[LATENCY])
  else $error("o_valid is not i_valid delayed by %0d", LATENCY);

  a_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                           o_valid |-> o_side == expect_side[LATENCY])
  else $error("o_side is not the sideband of the block");

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_data, o_side, o_sat}
  ))
  else $error("unknown output on a valid block");

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid))
  else $error("o_valid unknown out of reset");

  a_sat_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                o_valid |-> o_sat <= W_SAT'(2 * N * TREES))
  else $error("clip count above the number of clipping points");
`endif

endmodule
