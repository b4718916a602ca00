// =============================================================================
// ib_eq_start.sv : equalizer start from a Stokes-space estimate
// =============================================================================

module ib_eq_start
  import ib_pkg::*;
#(
  parameter int NGRAD     = 4,
  parameter int EST_SHIFT = 8
) (
  input logic i_clk,
  input logic i_rst_n,

  // Stage loads of the words in flight, t_k + 6 to t_k + 10
  input logic [4:0] i_load,

  // On-time samples of the gradient lanes
  input ce_t i_on_time[NGRAD][NPOL],

  // Clear the sums and the choice, add the word at t_k + 11
  input logic i_clear,
  input logic i_add,

  // Choice complete, and the centre taps of the chosen start
  output logic                  o_ready,
  output logic [1:0][W_TAP-1:0] o_centre[2*NPOL]
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int NFILTER = 2 * NPOL;
  localparam int NMOM = 6;  // 11, 22, 33, 12, 13, 23
  localparam int NCAND = 9;
  localparam int W_USQ = 2 * WE;  // one real product
  localparam int W_STOKES = 2 * WE + 3;
  localparam int W_S = 12;  // scaled Stokes component
  localparam int W_MOM = 2 * W_S;
  localparam int GROUP = 8;
  localparam int NGROUP = (NGRAD + GROUP - 1) / GROUP;
  localparam int W_GROUP = W_MOM + 3;
  localparam int W_WORD = W_MOM + $clog2(NGRAD) + 1;
  localparam int W_ACC = 36;
  localparam int W_COST = W_ACC + 2;
  localparam int WORDS = 1 << EST_SHIFT;
  localparam int W_COUNT = EST_SHIFT + 1;
  localparam int W_INDEX = 4;

  localparam int M11 = 0;
  localparam int M22 = 1;
  localparam int M33 = 2;
  localparam int M12 = 3;
  localparam int M13 = 4;
  localparam int M23 = 5;

  localparam logic signed [W_S-1:0] S_MAX = {1'b0, {(W_S - 1) {1'b1}}};
  localparam logic signed [W_S-1:0] S_MIN = {1'b1, {(W_S - 1) {1'b0}}};

  // Centre taps of the nine starts, Q2.14, real and imaginary
  localparam logic signed [W_TAP-1:0] ONE = 16'sd16384;
  localparam logic signed [W_TAP-1:0] C45 = 16'sd11585;
  localparam logic signed [W_TAP-1:0] C22 = 16'sd15137;
  localparam logic signed [W_TAP-1:0] S22 = 16'sd6270;
  localparam logic signed [W_TAP-1:0] HALF = 16'sd8192;

  typedef logic signed [W_TAP-1:0] part_t;
  typedef part_t [NFILTER-1:0][1:0] start_t;

  localparam start_t START[NCAND] = '{
      '{'{0, ONE}, '{0, 0}, '{0, 0}, '{0, ONE}},
      '{'{0, C45}, '{0, -C45}, '{0, C45}, '{0, C45}},
      '{'{0, C45}, '{-C45, 0}, '{-C45, 0}, '{0, C45}},
      '{'{0, C22}, '{0, -S22}, '{0, S22}, '{0, C22}},
      '{'{0, C22}, '{0, S22}, '{0, -S22}, '{0, C22}},
      '{'{0, C22}, '{-S22, 0}, '{-S22, 0}, '{0, C22}},
      '{'{0, C22}, '{S22, 0}, '{S22, 0}, '{0, C22}},
      '{'{0, C45}, '{-HALF, -HALF}, '{-HALF, HALF}, '{0, C45}},
      '{'{0, C45}, '{HALF, -HALF}, '{HALF, HALF}, '{0, C45}}
  };

  typedef logic signed [W_USQ-1:0] usq_t;
  typedef logic signed [W_MOM-1:0] mom_t;
  typedef logic signed [W_GROUP-1:0] group_t;
  typedef logic signed [W_WORD-1:0] word_t;
  typedef logic signed [W_ACC-1:0] acc_t;
  typedef logic signed [W_COST-1:0] cost_t;

  if (NGROUP > 4 || W_COUNT > 9) begin : g_size_check
    $error("start estimate does not fit its stages");
  end

  // ---------------------------------------------------------------------------
  // Sample products, t_k + 6
  // ---------------------------------------------------------------------------
  // Parts: xr xr, xi xi, yr yr, yi yi, xr yr, xi yi, xr yi, xi yr
  usq_t part_r[NGRAD][8];

  always_ff @(posedge i_clk) begin
    if (i_load[0]) begin
      for (int g = 0; g < NGRAD; g++) begin
        part_r[g][0] <= W_USQ'(i_on_time[g][0].re) * W_USQ'(i_on_time[g][0].re);
        part_r[g][1] <= W_USQ'(i_on_time[g][0].im) * W_USQ'(i_on_time[g][0].im);
        part_r[g][2] <= W_USQ'(i_on_time[g][1].re) * W_USQ'(i_on_time[g][1].re);
        part_r[g][3] <= W_USQ'(i_on_time[g][1].im) * W_USQ'(i_on_time[g][1].im);
        part_r[g][4] <= W_USQ'(i_on_time[g][0].re) * W_USQ'(i_on_time[g][1].re);
        part_r[g][5] <= W_USQ'(i_on_time[g][0].im) * W_USQ'(i_on_time[g][1].im);
        part_r[g][6] <= W_USQ'(i_on_time[g][0].re) * W_USQ'(i_on_time[g][1].im);
        part_r[g][7] <= W_USQ'(i_on_time[g][0].im) * W_USQ'(i_on_time[g][1].re);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stokes components, t_k + 7
  // ---------------------------------------------------------------------------
  logic signed [W_STOKES-1:0] stokes  [NGRAD][3];
  logic signed [W_STOKES-9:0] scaled_r[NGRAD][3];
  logic signed [     W_S-1:0] s       [NGRAD][3];

  always_comb begin
    for (int g = 0; g < NGRAD; g++) begin
      stokes[g][0] = (W_STOKES'(part_r[g][0]) + W_STOKES'(part_r[g][1]))
                   - (W_STOKES'(part_r[g][2]) + W_STOKES'(part_r[g][3]));
      stokes[g][1] = (W_STOKES'(part_r[g][4]) + W_STOKES'(part_r[g][5])) <<< 1;
      stokes[g][2] = (W_STOKES'(part_r[g][6]) - W_STOKES'(part_r[g][7])) <<< 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load[1]) begin
      for (int g = 0; g < NGRAD; g++) begin
        for (int j = 0; j < 3; j++) begin
          scaled_r[g][j] <= (W_STOKES - 8)'(stokes[g][j] >>> 8);
        end
      end
    end
  end

  // Saturation to 12 bits ahead of the moment products
  always_comb begin
    for (int g = 0; g < NGRAD; g++) begin
      for (int j = 0; j < 3; j++) begin
        if (scaled_r[g][j] > (W_STOKES - 8)'(S_MAX)) begin
          s[g][j] = S_MAX;
        end else if (scaled_r[g][j] < (W_STOKES - 8)'(S_MIN)) begin
          s[g][j] = S_MIN;
        end else begin
          s[g][j] = W_S'(scaled_r[g][j]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Moments, t_k + 8, and lane sums, t_k + 9 and t_k + 10
  // ---------------------------------------------------------------------------
  mom_t   moment_r [NMOM] [NGROUP*GROUP];
  group_t group_nxt[NMOM] [           4];
  group_t group_r  [NMOM] [           4];
  word_t  word_r   [NMOM];

  always_ff @(posedge i_clk) begin
    if (i_load[2]) begin
      for (int g = 0; g < NGROUP * GROUP; g++) begin
        for (int m = 0; m < NMOM; m++) begin
          moment_r[m][g] <= '0;
        end
      end
      for (int g = 0; g < NGRAD; g++) begin
        moment_r[M11][g] <= W_MOM'(s[g][0]) * W_MOM'(s[g][0]);
        moment_r[M22][g] <= W_MOM'(s[g][1]) * W_MOM'(s[g][1]);
        moment_r[M33][g] <= W_MOM'(s[g][2]) * W_MOM'(s[g][2]);
        moment_r[M12][g] <= W_MOM'(s[g][0]) * W_MOM'(s[g][1]);
        moment_r[M13][g] <= W_MOM'(s[g][0]) * W_MOM'(s[g][2]);
        moment_r[M23][g] <= W_MOM'(s[g][1]) * W_MOM'(s[g][2]);
      end
    end
  end

  always_comb begin
    for (int m = 0; m < NMOM; m++) begin
      for (int b = 0; b < 4; b++) begin
        group_nxt[m][b] = '0;
      end
      for (int b = 0; b < NGROUP; b++) begin
        group_nxt[m][b] = ((W_GROUP'(moment_r[m][GROUP*b+0]) + W_GROUP'(moment_r[m][GROUP*b+1]))
                         + (W_GROUP'(moment_r[m][GROUP*b+2]) + W_GROUP'(moment_r[m][GROUP*b+3])))
                        + ((W_GROUP'(moment_r[m][GROUP*b+4]) + W_GROUP'(moment_r[m][GROUP*b+5]))
                         + (W_GROUP'(moment_r[m][GROUP*b+6]) + W_GROUP'(moment_r[m][GROUP*b+7])));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load[3]) begin
      group_r <= group_nxt;
    end
    if (i_load[4]) begin
      for (int m = 0; m < NMOM; m++) begin
        word_r[m] <= (W_WORD'(group_r[m][0]) + W_WORD'(group_r[m][1]))
                   + (W_WORD'(group_r[m][2]) + W_WORD'(group_r[m][3]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sums over the words, t_k + 11
  // ---------------------------------------------------------------------------
  acc_t               sum_r   [NMOM];
  logic [W_COUNT-1:0] count_r;
  logic               full;

  assign full = (count_r == W_COUNT'(WORDS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int m = 0; m < NMOM; m++) begin
        sum_r[m] <= '0;
      end
      count_r <= '0;
    end else if (i_add && !full) begin
      for (int m = 0; m < NMOM; m++) begin
        sum_r[m] <= sum_r[m] + W_ACC'(word_r[m]);
      end
      count_r <= count_r + W_COUNT'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Costs, one per clock, and the smallest
  // ---------------------------------------------------------------------------
  // Cost j is twice d^T M d for the direction d of start j, formed from its
  // operands registered one clock before. Ties keep the lower index.
  logic  [W_INDEX-1:0] index_r;
  acc_t                first_nxt;
  acc_t                second_nxt;
  acc_t                mixed_nxt;
  logic                minus_nxt;
  acc_t                first_r;
  acc_t                second_r;
  acc_t                mixed_r;
  logic                minus_r;
  logic  [W_INDEX-1:0] operand_index_r;
  logic                operand_valid_r;
  cost_t               cost_r;
  logic  [W_INDEX-1:0] cost_index_r;
  logic                cost_valid_r;
  cost_t               best_r;
  logic  [W_INDEX-1:0] best_index_r;
  logic                ready_r;

  always_comb begin
    minus_nxt = 1'b0;
    mixed_nxt = '0;
    case (index_r)
      4'd0: begin
        first_nxt  = sum_r[M11];
        second_nxt = sum_r[M11];
      end
      4'd1: begin
        first_nxt  = sum_r[M22];
        second_nxt = sum_r[M22];
      end
      4'd2: begin
        first_nxt  = sum_r[M33];
        second_nxt = sum_r[M33];
      end
      4'd3, 4'd4: begin
        first_nxt  = sum_r[M11];
        second_nxt = sum_r[M22];
        mixed_nxt  = sum_r[M12];
        minus_nxt  = (index_r == 4'd4);
      end
      4'd5, 4'd6: begin
        first_nxt  = sum_r[M11];
        second_nxt = sum_r[M33];
        mixed_nxt  = sum_r[M13];
        minus_nxt  = (index_r == 4'd6);
      end
      default: begin
        first_nxt  = sum_r[M22];
        second_nxt = sum_r[M33];
        mixed_nxt  = sum_r[M23];
        minus_nxt  = (index_r == 4'd8);
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      index_r         <= '0;
      operand_valid_r <= 1'b0;
      cost_valid_r    <= 1'b0;
      ready_r         <= 1'b0;
    end else begin
      operand_valid_r <= 1'b0;
      cost_valid_r    <= operand_valid_r;
      if (full && index_r < W_INDEX'(NCAND)) begin
        operand_valid_r <= 1'b1;
        index_r         <= index_r + W_INDEX'(1);
      end
      if (cost_valid_r && cost_index_r == W_INDEX'(NCAND - 1)) begin
        ready_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    first_r <= first_nxt;
    second_r <= second_nxt;
    mixed_r <= mixed_nxt;
    minus_r <= minus_nxt;
    operand_index_r <= index_r;
    cost_r          <= (W_COST'(first_r) + W_COST'(second_r))
                     + (minus_r ? -(W_COST'(mixed_r) <<< 1) : (W_COST'(mixed_r) <<< 1));
    cost_index_r <= operand_index_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      best_r       <= '0;
      best_index_r <= '0;
    end else if (cost_valid_r && (cost_index_r == '0 || cost_r < best_r)) begin
      best_r       <= cost_r;
      best_index_r <= cost_index_r;
    end
  end

  assign o_ready = ready_r;

  always_comb begin
    for (int f = 0; f < NFILTER; f++) begin
      o_centre[f] = '0;
    end
    for (int j = 0; j < NCAND; j++) begin
      if (best_index_r == W_INDEX'(j)) begin
        for (int f = 0; f < NFILTER; f++) begin
          o_centre[f][0] = START[j][f][0];
          o_centre[f][1] = START[j][f][1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The diagonal sums are sums of squares
  a_diagonal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sum_r[M11] >= 0 && sum_r[M22] >= 0 && sum_r[M33] >= 0);

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= W_COUNT'(WORDS));

  // Every start is unitary at its centre tap to within the rounding of Q2.14
  for (genvar j = 0; j < NCAND; j++) begin : g_unitary
    localparam int ROW_X = START[j][0][0] * START[j][0][0] + START[j][0][1] * START[j][0][1]
                         + START[j][1][0] * START[j][1][0] + START[j][1][1] * START[j][1][1];
    if (ROW_X < 268419072 || ROW_X > 268451840) begin : g_fail
      $error("start %0d is not unitary", j);
    end
  end
`endif

endmodule
