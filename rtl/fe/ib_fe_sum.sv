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

  typedef logic signed [63:0] ref_t;
  typedef logic [COUNT1-1:0][W_OUT-1:0] level1_t;

  localparam ref_t BOUND1 = ref_t'(GROUP1) <<< (W_IN - 1);
  localparam ref_t BOUND2 = BOUND1 * GROUP2;

  function automatic ref_t group_sum(logic [COUNT-1:0][W_IN-1:0] data, int g);
    ref_t sum;
    sum = '0;
    for (int i = 0; i < GROUP1; i++) begin
      if (g * GROUP1 + i < COUNT) sum += ref_t'($signed(data[g*GROUP1+i]));
    end
    return sum;
  endfunction

  function automatic bit level1_ok(logic [COUNT-1:0][W_IN-1:0] data,
                                   logic [COUNT1-1:0][W_OUT-1:0] level1);
    for (int g = 0; g < COUNT1; g++) begin
      if (ref_t'($signed(level1[g])) != group_sum(data, g)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit level2_ok(logic [COUNT1-1:0][W_OUT-1:0] level1,
                                   logic [COUNT2-1:0][W_OUT-1:0] level2);
    for (int g = 0; g < COUNT2; g++) begin
      ref_t sum;
      sum = '0;
      for (int i = 0; i < GROUP2; i++) begin
        if (g * GROUP2 + i < COUNT1) sum += ref_t'($signed(level1[g*GROUP2+i]));
      end
      if (ref_t'($signed(level2[g])) != sum) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic ref_t level2_total(logic [COUNT2-1:0][W_OUT-1:0] level2);
    ref_t sum;
    sum = '0;
    for (int i = 0; i < COUNT2; i++) begin
      sum += ref_t'($signed(level2[i]));
    end
    return sum;
  endfunction

  function automatic bit bounded(level1_t value, int count, ref_t bound);
    for (int i = 0; i < count; i++) begin
      ref_t v;
      v = ref_t'($signed(value[i]));
      if (v > bound || v < -bound) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Each level is the exact sum of the one before, one word later. The
  // registers have no reset, so the later levels are checked only once their
  // inputs lie within what a word can give.
  a_level1 :
  assert property (@(posedge i_clk) i_advance && !$isunknown(
      i_data
  ) |=> level1_ok(
      $past(i_data), level1_r
  ));

  a_level2 :
  assert property (@(posedge i_clk) i_advance && !$isunknown(
      level1_r
  ) && bounded(
      level1_r, COUNT1, BOUND1
  ) |=> level2_ok(
      $past(level1_r), level2_r
  ));

  a_level3 :
  assert property (@(posedge i_clk) i_advance && !$isunknown(
      level2_r
  ) && bounded(
      level1_t'(level2_r), COUNT2, BOUND2
  ) |=> ref_t'(o_sum) == level2_total(
      $past(level2_r)
  ));
`endif

endmodule
