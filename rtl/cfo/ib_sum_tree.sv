// =============================================================================
// ib_sum_tree.sv : pipelined signed adder tree, three stages
// =============================================================================

module ib_sum_tree #(
  parameter int NIN   = 8,
  parameter int W_IN  = 8,
  parameter int W_OUT = 16
) (
  input logic i_clk,

  // Stage loads, one per pipeline register
  input logic [2:0] i_load,

  input  logic        [  NIN-1:0][W_IN-1:0] i_data,
  output logic signed [W_OUT-1:0]           o_sum
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int GROUP = 8;  // three adder levels per stage
  localparam int NGROUP1 = (NIN + GROUP - 1) / GROUP;
  localparam int NGROUP2 = (NGROUP1 + GROUP - 1) / GROUP;

  typedef logic signed [W_OUT-1:0] sum_t;

  // ---------------------------------------------------------------------------
  // Stage 1
  // ---------------------------------------------------------------------------
  sum_t [NGROUP1-1:0] stage1_nxt;
  sum_t [NGROUP1-1:0] stage1_r;

  always_comb begin
    for (int g = 0; g < NGROUP1; g++) begin
      stage1_nxt[g] = '0;
      for (int i = g * GROUP; i < (g + 1) * GROUP; i++) begin
        if (i < NIN) begin
          stage1_nxt[g] = stage1_nxt[g] + W_OUT'($signed(i_data[i]));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load[0]) begin
      stage1_r <= stage1_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2
  // ---------------------------------------------------------------------------
  sum_t [NGROUP2-1:0] stage2_nxt;
  sum_t [NGROUP2-1:0] stage2_r;

  always_comb begin
    for (int g = 0; g < NGROUP2; g++) begin
      stage2_nxt[g] = '0;
      for (int i = g * GROUP; i < (g + 1) * GROUP; i++) begin
        if (i < NGROUP1) begin
          stage2_nxt[g] = stage2_nxt[g] + stage1_r[i];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load[1]) begin
      stage2_r <= stage2_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3
  // ---------------------------------------------------------------------------
  sum_t stage3_nxt;
  sum_t stage3_r;

  always_comb begin
    stage3_nxt = '0;
    for (int i = 0; i < NGROUP2; i++) begin
      stage3_nxt = stage3_nxt + stage2_r[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load[2]) begin
      stage3_r <= stage3_nxt;
    end
  end

  assign o_sum = stage3_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  if (NGROUP2 > GROUP || W_OUT < W_IN + $clog2(NIN + 1)) begin : g_size_check
    $error("adder tree too small for its inputs");
  end

  sum_t total_in;

  always_comb begin
    total_in = '0;
    for (int i = 0; i < NIN; i++) begin
      total_in = total_in + W_OUT'($signed(i_data[i]));
    end
  end

  // A word that passes the three stages in consecutive clocks leaves as its exact sum
  a_sum :
  assert property (@(posedge i_clk) i_load[0] ##1 i_load[1] ##1 i_load[2] |=> (o_sum == $past(
      total_in, 3
  )));
`endif

endmodule
