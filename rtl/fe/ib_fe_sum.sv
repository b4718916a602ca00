// =============================================================================
// ib_fe_sum.sv : word-advanced three-stage adder tree
// =============================================================================

module ib_fe_sum #(
  parameter int COUNT = 32,
  parameter int W_IN  = 6,
  parameter int W_OUT = 14
) (
  input  logic                              i_clk,
  input  logic                              i_advance,
  input  logic        [COUNT-1:0][W_IN-1:0] i_data,
  output logic signed [W_OUT-1:0]           o_sum
);

  localparam int GROUP1 = 8;
  localparam int GROUP2 = 8;
  localparam int GROUP3 = 4;
  localparam int COUNT1 = (COUNT + GROUP1 - 1) / GROUP1;
  localparam int COUNT2 = (COUNT1 + GROUP2 - 1) / GROUP2;

  logic        [COUNT1-1:0][W_OUT-1:0] level1_r;
  logic        [COUNT1-1:0][W_OUT-1:0] level1_nxt;
  logic        [COUNT2-1:0][W_OUT-1:0] level2_r;
  logic        [COUNT2-1:0][W_OUT-1:0] level2_nxt;
  logic signed [ W_OUT-1:0]            level3_r;
  logic signed [ W_OUT-1:0]            level3_nxt;

  // ---------------------------------------------------------------------------
  // Partial sums
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int g = 0; g < COUNT1; g++) begin
      level1_nxt[g] = '0;
      for (int i = 0; i < GROUP1; i++) begin
        if (g * GROUP1 + i < COUNT) begin
          level1_nxt[g] = W_OUT'($signed(level1_nxt[g]) + $signed(i_data[g*GROUP1+i]));
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < COUNT2; g++) begin
      level2_nxt[g] = '0;
      for (int i = 0; i < GROUP2; i++) begin
        if (g * GROUP2 + i < COUNT1) begin
          level2_nxt[g] = W_OUT'($signed(level2_nxt[g]) + $signed(level1_r[g*GROUP2+i]));
        end
      end
    end
  end

  always_comb begin
    level3_nxt = '0;
    for (int i = 0; i < COUNT2; i++) begin
      level3_nxt = level3_nxt + $signed(level2_r[i]);
    end
  end

  // Statistics need no reset: the loops count words before using them
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      level1_r <= level1_nxt;
      level2_r <= level2_nxt;
      level3_r <= level3_nxt;
    end
  end

  assign o_sum = level3_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    if (COUNT2 > GROUP3)
      $fatal(1, "ib_fe_sum: COUNT %0d exceeds %0d", COUNT, GROUP1 * GROUP2 * GROUP3);
  end
`endif

endmodule
