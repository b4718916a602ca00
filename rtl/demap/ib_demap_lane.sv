// =============================================================================
// ib_demap_lane.sv : LLRs of one 16-QAM symbol
// =============================================================================

module ib_demap_lane
  import ib_pkg::*;
(
  input logic i_clk,

  // Stage loads, one per pipeline register
  input logic i_load_metric,
  input logic i_load_plain,
  input logic i_load_pair,
  input logic i_load_result,

  input csym_t   i_data,
  input llr_op_t i_scale,
  input logic    i_diff,

  // Sums l0 + l2 and l0 - l2 of the previous symbol, and of this one
  input  llr_quad_t [1:0] i_prev,
  output llr_quad_t [1:0] o_quad,

  output llr_t [3:0] o_llr,
  output logic [5:0] o_clip
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  // The lane takes no parameters so that a hierarchical build can share it
  localparam int LOG2_UNIT = LOG2_SYM_UNIT;
  localparam int W_METRIC = W_SYM + 4;
  localparam int W_PROD = W_METRIC + W_LLR_OP + 1;
  localparam int W_COMPONENT_PROD = W_SYM + W_LLR_OP + 1;
  localparam int SHIFT = LLR_OP_FRAC + LOG2_UNIT;
  localparam int W_SHIFT = W_PROD - SHIFT;
  localparam int W_PAIR = W_LLR + 3;
  localparam int W_DIFF = W_PAIR + 1;

  localparam logic signed [W_SYM-1:0] TWO_UNITS = W_SYM'(2) <<< LOG2_UNIT;
  localparam logic signed [W_PROD-1:0] HALF = W_PROD'(1) <<< (SHIFT - 1);
  localparam logic signed [W_LLR-1:0] LLR_MAX = {1'b0, {(W_LLR - 1) {1'b1}}};
  localparam logic signed [W_LLR-1:0] LLR_MIN = {1'b1, {(W_LLR - 1) {1'b0}}};

  // Dimensions and quadrant sums
  localparam int DIM_I = 0;
  localparam int DIM_Q = 1;
  localparam int QUAD_SUM = 0;
  localparam int QUAD_DIFF = 1;

  typedef logic signed [W_PROD-1:0] prod_t;
  typedef logic signed [W_COMPONENT_PROD-1:0] component_prod_t;
  typedef logic signed [W_PAIR-1:0] pair_t;
  typedef logic signed [W_DIFF-1:0] diff_t;

  // ---------------------------------------------------------------------------
  // Scale products and regions
  // ---------------------------------------------------------------------------
  // The metric is piecewise linear in v, so m g is assembled in the next stage
  // from v g and g.
  logic signed     [1:0][W_SYM-1:0] component;
  component_prod_t [1:0]            product_nxt;
  component_prod_t [1:0]            product_r;
  logic            [1:0]            negative_r;
  logic            [1:0]            above_r;
  logic            [1:0]            below_r;
  llr_op_t                          scale_r;
  logic                             diff_metric_r;

  assign component[DIM_I] = i_data.re;
  assign component[DIM_Q] = i_data.im;

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      product_nxt[d] = W_COMPONENT_PROD'($signed(component[d])) *
          W_COMPONENT_PROD'($signed({1'b0, i_scale}));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load_metric) begin
      product_r      <= product_nxt;
      negative_r     <= {component[DIM_Q][W_SYM-1], component[DIM_I][W_SYM-1]};
      above_r[DIM_I] <= $signed(component[DIM_I]) > TWO_UNITS;
      above_r[DIM_Q] <= $signed(component[DIM_Q]) > TWO_UNITS;
      below_r[DIM_I] <= $signed(component[DIM_I]) < -TWO_UNITS;
      below_r[DIM_Q] <= $signed(component[DIM_Q]) < -TWO_UNITS;
      scale_r        <= i_scale;
      diff_metric_r  <= i_diff;
    end
  end

  // ---------------------------------------------------------------------------
  // Plain LLRs: assemble m g, round and saturate
  // ---------------------------------------------------------------------------
  // Sign bit: -8 v g + 8 u g above, -8 v g - 8 u g below, -4 v g between.
  // Inner bit: 4 |v| g - 8 u g, with u the grid unit.
  prod_t                     unit_scale;
  prod_t       [        1:0] product;
  prod_t                     scaled           [4];
  logic signed [W_SHIFT-1:0] shifted          [4];
  logic        [        3:0] over;
  logic        [        3:0] under;
  llr_t        [        3:0] plain_nxt;
  llr_t        [        3:0] plain_r;
  logic        [        3:0] plain_clip_r;
  logic        [        1:0] negative_plain_r;
  logic                      diff_plain_r;
  llr_quad_t   [        1:0] quad_nxt;
  llr_quad_t   [        1:0] prev_r;

  assign unit_scale = W_PROD'($signed({1'b0, scale_r})) <<< (LOG2_UNIT + 3);

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      product[d] = W_PROD'(product_r[d]);
      if (above_r[d]) begin
        scaled[2*d] = -(product[d] <<< 3) + unit_scale + HALF;
      end else if (below_r[d]) begin
        scaled[2*d] = -(product[d] <<< 3) - unit_scale + HALF;
      end else begin
        scaled[2*d] = -(product[d] <<< 2) + HALF;
      end
      if (negative_r[d]) begin
        scaled[2*d+1] = -(product[d] <<< 2) - unit_scale + HALF;
      end else begin
        scaled[2*d+1] = (product[d] <<< 2) - unit_scale + HALF;
      end
    end
    for (int b = 0; b < 4; b++) begin
      shifted[b]   = W_SHIFT'(scaled[b] >>> SHIFT);
      over[b]      = shifted[b] > W_SHIFT'(LLR_MAX);
      under[b]     = shifted[b] < W_SHIFT'(LLR_MIN);
      plain_nxt[b] = over[b] ? LLR_MAX : under[b] ? LLR_MIN : shifted[b][W_LLR-1:0];
    end
    quad_nxt[QUAD_SUM]  = llr_quad_t'(plain_nxt[0]) + llr_quad_t'(plain_nxt[2]);
    quad_nxt[QUAD_DIFF] = llr_quad_t'(plain_nxt[0]) - llr_quad_t'(plain_nxt[2]);
  end

  always_ff @(posedge i_clk) begin
    if (i_load_plain) begin
      plain_r          <= plain_nxt;
      plain_clip_r     <= over | under;
      negative_plain_r <= negative_r;
      diff_plain_r     <= diff_metric_r;
      prev_r           <= i_prev;
    end
  end

  // The sums leave before the plain register, and the sums of the previous
  // lane enter a register of their own. No lane border then lies between a
  // register and arithmetic of the next lane, which would leave the wire
  // between the lanes almost no time.
  assign o_quad = quad_nxt;

  // ---------------------------------------------------------------------------
  // Quadrant step metrics
  // ---------------------------------------------------------------------------
  // Twice the quadrant metric: quadrant 0 is -l0 - l2, 1 is l0 - l2, 2 is
  // l0 + l2 and 3 is -l0 + l2. Step d keeps the best previous and current
  // quadrant pair whose difference is d.
  pair_t [3:0] metric_cur;
  pair_t [3:0] step_nxt;
  pair_t [3:0] step_r;
  llr_t  [3:0] plain_pair_r;
  logic  [3:0] plain_clip_pair_r;
  logic  [1:0] negative_pair_r;
  logic        diff_pair_r;

  function automatic pair_t quadrant_metric(llr_t l0, llr_t l2, int q);
    pair_t m0;
    pair_t m2;
    m0 = W_PAIR'(l0);
    m2 = W_PAIR'(l2);
    case (q)
      0:       return -m0 - m2;
      1:       return m0 - m2;
      2:       return m0 + m2;
      default: return -m0 + m2;
    endcase
  endfunction

  // Current metric plus the previous quadrant q, one add or subtract
  function automatic pair_t add_previous(pair_t current, llr_quad_t [1:0] previous, int q);
    pair_t sum;
    pair_t diff;
    sum  = W_PAIR'(previous[QUAD_SUM]);
    diff = W_PAIR'(previous[QUAD_DIFF]);
    case (q)
      0:       return current - sum;
      1:       return current + diff;
      2:       return current + sum;
      default: return current - diff;
    endcase
  endfunction

  function automatic pair_t pair_max(pair_t a, pair_t b);
    return (a > b) ? a : b;
  endfunction

  always_comb begin
    for (int q = 0; q < 4; q++) begin
      metric_cur[q] = quadrant_metric(plain_r[0], plain_r[2], q);
    end
    for (int d = 0; d < 4; d++) begin
      step_nxt[d] = pair_max(
        pair_max(
          add_previous(metric_cur[d%4], prev_r, 0), add_previous(metric_cur[(d+1)%4], prev_r, 1)
        ),
        pair_max(
          add_previous(
            metric_cur[(d+2)%4], prev_r, 2
          ),
          add_previous(
            metric_cur[(d+3)%4], prev_r, 3))
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load_pair) begin
      step_r            <= step_nxt;
      plain_pair_r      <= plain_r;
      plain_clip_pair_r <= plain_clip_r;
      negative_pair_r   <= negative_plain_r;
      diff_pair_r       <= diff_plain_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Differential LLRs and output select
  // ---------------------------------------------------------------------------
  // u0 is 0 for steps 0 and 1, u2 is 0 for steps 0 and 3. The metric sums are
  // twice the LLR, so the difference is halved with rounding.
  diff_t [1:0] step_diff;
  diff_t [1:0] halved;
  logic  [1:0] diff_over;
  logic  [1:0] diff_under;
  llr_t  [1:0] diff_llr;
  logic        rotated;
  llr_t  [3:0] llr_nxt;

  always_comb begin
    step_diff[0] = W_DIFF'(pair_max(step_r[0], step_r[1])) -
        W_DIFF'(pair_max(step_r[2], step_r[3]));
    step_diff[1] = W_DIFF'(pair_max(step_r[0], step_r[3])) -
        W_DIFF'(pair_max(step_r[1], step_r[2]));
    for (int u = 0; u < 2; u++) begin
      halved[u]     = (step_diff[u] + W_DIFF'(1)) >>> 1;
      diff_over[u]  = halved[u] > W_DIFF'(LLR_MAX);
      diff_under[u] = halved[u] < W_DIFF'(LLR_MIN);
      diff_llr[u]   = diff_over[u] ? LLR_MAX : diff_under[u] ? LLR_MIN : halved[u][W_LLR-1:0];
    end
    rotated = negative_pair_r[DIM_I] ^ negative_pair_r[DIM_Q];
    if (diff_pair_r) begin
      llr_nxt[0] = diff_llr[0];
      llr_nxt[1] = rotated ? plain_pair_r[3] : plain_pair_r[1];
      llr_nxt[2] = diff_llr[1];
      llr_nxt[3] = rotated ? plain_pair_r[1] : plain_pair_r[3];
    end else begin
      llr_nxt = plain_pair_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load_result) begin
      o_llr  <= llr_nxt;
      o_clip <= {{2{diff_pair_r}} & (diff_over | diff_under), plain_clip_pair_r};
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  if (W_SHIFT < W_LLR + 1 || LOG2_UNIT < 1) begin : g_width_check
    $error("demapper word lengths out of range");
  end

  a_step_range :
  assert property (@(posedge i_clk)
    i_load_pair |-> (step_nxt[0] <= pair_t'(4 * (1 <<< (W_LLR - 1))))
                 && (step_nxt[0] >= -pair_t'(4 * (1 <<< (W_LLR - 1)))));
`endif

endmodule
