// =============================================================================
// ib_cpr_segment.sv : coarse winner and fine centre of one segment
// =============================================================================

module ib_cpr_segment
  import ib_pkg::*;
  import ib_cpr_pkg::*;
(
  input logic i_clk,

  // Stage loads: tree part, tree total, then the minimum stages
  input logic [CMIN_STAGES+1:0] i_load,

  input  met_t    [BPS_WINDOW-1:0][BPS_COARSE-1:0] i_metric,
  output coarse_t                                  o_coarse
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int LOAD_GROUP = 0;
  localparam int LOAD_TOTAL = 1;
  localparam int LOAD_MIN = 2;
  localparam int NGROUP = BPS_WINDOW / TREE_GROUP;
  localparam int W_GROUP = W_MET + $clog2(TREE_GROUP);

  typedef logic [W_GROUP-1:0] group_t;

  // ---------------------------------------------------------------------------
  // Coarse window sums
  // ---------------------------------------------------------------------------
  // Balanced pairwise tree over a power-of-two count
  function automatic sum_t tree_sum(input sum_t values[TREE_GROUP], input int count);
    sum_t node[TREE_GROUP];
    node = values;
    for (int width = count; width > 1; width = width / 2) begin
      for (int i = 0; i < width / 2; i++) begin
        node[i] = node[2*i] + node[2*i+1];
      end
    end
    return node[0];
  endfunction

  group_t [BPS_COARSE-1:0][NGROUP-1:0] group_r;
  sum_t   [BPS_COARSE-1:0]             total_r;

  always_ff @(posedge i_clk) begin
    if (i_load[LOAD_GROUP]) begin
      for (int k = 0; k < BPS_COARSE; k++) begin
        for (int g = 0; g < NGROUP; g++) begin
          sum_t leaf[TREE_GROUP];
          for (int b = 0; b < TREE_GROUP; b++) begin
            leaf[b] = sum_t'(i_metric[g*TREE_GROUP+b][k]);
          end
          group_r[k][g] <= group_t'(tree_sum(leaf, TREE_GROUP));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load[LOAD_TOTAL]) begin
      for (int k = 0; k < BPS_COARSE; k++) begin
        sum_t leaf[TREE_GROUP];
        for (int g = 0; g < TREE_GROUP; g++) begin
          leaf[g] = '0;
        end
        for (int g = 0; g < NGROUP; g++) begin
          leaf[g] = sum_t'(group_r[k][g]);
        end
        total_r[k] <= tree_sum(leaf, NGROUP);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coarse minimum
  // ---------------------------------------------------------------------------
  ib_cpr_argmin #(
    .NIN      (BPS_COARSE),
    .WIDTH    (W_SUM),
    .PER_STAGE(MIN_PER_STAGE),
    .STAGES   (CMIN_STAGES)
  ) u_argmin (
    .i_clk  (i_clk),
    .i_load (i_load[LOAD_MIN+:CMIN_STAGES]),
    .i_value(total_r),
    .o_index(o_coarse)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  if (BPS_WINDOW % TREE_GROUP != 0) begin : g_group_check
    $error("window length must be a multiple of the tree group");
  end

  if (NGROUP > TREE_GROUP || (1 << $clog2(
          NGROUP
      )) != NGROUP || (1 << $clog2(
          TREE_GROUP
      )) != TREE_GROUP) begin : g_tree_check
    $error("tree group and group count must be powers of two");
  end

  if (W_SUM < W_GROUP + $clog2(NGROUP)) begin : g_width_check
    $error("coarse sum width too small");
  end

  typedef logic [63:0] total_t;

  // Window sum of each coarse phase at full width
  function automatic bit totals_ok(met_t [BPS_WINDOW-1:0][BPS_COARSE-1:0] metric,
                                   sum_t [BPS_COARSE-1:0] total);
    for (int k = 0; k < BPS_COARSE; k++) begin
      total_t sum;
      sum = '0;
      for (int w = 0; w < BPS_WINDOW; w++) begin
        sum += total_t'(metric[w][k]);
      end
      if (total_t'(total[k]) != sum) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Each total is the exact window sum of the word two clocks before
  a_total :
  assert property (@(posedge i_clk) i_load[LOAD_GROUP] && !$isunknown(
      i_metric
  ) ##1 i_load[LOAD_TOTAL] |=> totals_ok(
      $past(i_metric, 2), total_r
  ));
`endif

endmodule
