// =============================================================================
// ib_cpr_argmin.sv : pipelined index of the smallest sum
// =============================================================================

module ib_cpr_argmin #(
  parameter int NIN       = 16,
  parameter int WIDTH     = 16,
  parameter int PER_STAGE = 2,
  parameter int STAGES    = (($clog2(NIN) + PER_STAGE - 1) / PER_STAGE),
  parameter int W_IDX     = $clog2(NIN)
) (
  input  logic                         i_clk,
  input  logic [STAGES-1:0]            i_load,
  input  logic [   NIN-1:0][WIDTH-1:0] i_value,
  output logic [ W_IDX-1:0]            o_index
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int LEVELS = $clog2(NIN);

  // Nodes at a level of the tree
  function automatic int count_at(int level);
    int count;
    count = NIN;
    for (int l = 0; l < level; l++) begin
      count = (count + 1) / 2;
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Compare tree
  // ---------------------------------------------------------------------------
  // The left node keeps a tie, so the smallest index wins among equal sums.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int COUNT = count_at(level);

    logic [WIDTH-1:0] value[COUNT];
    logic [W_IDX-1:0] index[COUNT];

    if (level == 0) begin : g_leaf
      for (genvar i = 0; i < COUNT; i++) begin : g_node
        assign value[i] = i_value[i];
        assign index[i] = W_IDX'(i);
      end
    end else begin : g_compare
      localparam int COUNT_IN = count_at(level - 1);
      localparam bit REGISTER = (level % PER_STAGE == 0) || (level == LEVELS);
      localparam int STAGE = (level - 1) / PER_STAGE;

      logic [WIDTH-1:0] value_nxt[COUNT];
      logic [W_IDX-1:0] index_nxt[COUNT];

      for (genvar i = 0; i < COUNT; i++) begin : g_node
        if (2 * i + 1 < COUNT_IN) begin : g_pair
          logic right;
          assign right = g_level[level-1].value[2*i+1] < g_level[level-1].value[2*i];
          assign value_nxt[i] = right ? g_level[level-1].value[2*i+1] : g_level[level-1].value[2*i];
          assign index_nxt[i] = right ? g_level[level-1].index[2*i+1] : g_level[level-1].index[2*i];
        end else begin : g_single
          assign value_nxt[i] = g_level[level-1].value[2*i];
          assign index_nxt[i] = g_level[level-1].index[2*i];
        end

        if (REGISTER) begin : g_register
          always_ff @(posedge i_clk) begin
            if (i_load[STAGE]) begin
              value[i] <= value_nxt[i];
              index[i] <= index_nxt[i];
            end
          end
        end else begin : g_wire
          assign value[i] = value_nxt[i];
          assign index[i] = index_nxt[i];
        end
      end
    end
  end

  assign o_index = g_level[LEVELS].index[0];

  logic unused_value;
  assign unused_value = ^g_level[LEVELS].value[0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  if (NIN < 2 || STAGES != (LEVELS + PER_STAGE - 1) / PER_STAGE) begin : g_stage_check
    $error("argmin stage count does not match its levels");
  end

  // First index of the smallest value
  function automatic logic [W_IDX-1:0] first_min(logic [NIN-1:0][WIDTH-1:0] value);
    logic [W_IDX-1:0] best;
    best = '0;
    for (int i = 1; i < NIN; i++) begin
      if (value[i] < value[best]) best = W_IDX'(i);
    end
    return best;
  endfunction

  // The loads are a chain, so the word leaving the last stage entered STAGES
  // clocks before
  for (genvar s = 1; s < STAGES; s++) begin : g_chain
    a_chain :
    assert property (@(posedge i_clk) i_load[s] |-> $past(i_load[s-1]));
  end

  a_index :
  assert property (@(posedge i_clk) i_load[STAGES-1] && !$isunknown(
      $past(i_value, STAGES - 1)
  ) |=> int'(o_index) < NIN && o_index == first_min(
      $past(i_value, STAGES)
  ));
`endif

endmodule
