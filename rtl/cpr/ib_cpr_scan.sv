// =============================================================================
// ib_cpr_scan.sv : pipelined parallel prefix sum
// =============================================================================

module ib_cpr_scan #(
  parameter int NELEM     = 32,
  parameter int WIDTH     = 16,
  parameter int PER_STAGE = 3,
  parameter int STAGES    = (($clog2(NELEM) + PER_STAGE - 1) / PER_STAGE)
) (
  input  logic                         i_clk,
  input  logic [STAGES-1:0]            i_load,
  input  logic [ NELEM-1:0][WIDTH-1:0] i_value,
  output logic [ NELEM-1:0][WIDTH-1:0] o_prefix
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int LEVELS = $clog2(NELEM);

  // ---------------------------------------------------------------------------
  // Sklansky levels
  // ---------------------------------------------------------------------------
  // At level l every element with bit l of its index set adds the last
  // element of the lower half of its block of 2^(l+1). The sum is modulo
  // 2^WIDTH, so the caller sizes WIDTH for the whole span.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    logic [NELEM-1:0][WIDTH-1:0] value;

    if (level == 0) begin : g_leaf
      assign value = i_value;
    end else begin : g_add
      localparam int BIT = level - 1;
      localparam bit REGISTER = (level % PER_STAGE == 0) || (level == LEVELS);
      localparam int STAGE = (level - 1) / PER_STAGE;

      logic [NELEM-1:0][WIDTH-1:0] value_nxt;

      for (genvar e = 0; e < NELEM; e++) begin : g_elem
        if (((e >> BIT) & 1) == 1) begin : g_sum
          localparam int FROM = ((e >> BIT) << BIT) - 1;
          assign value_nxt[e] = g_level[level-1].value[e] + g_level[level-1].value[FROM];
        end else begin : g_pass
          assign value_nxt[e] = g_level[level-1].value[e];
        end
      end

      if (REGISTER) begin : g_register
        always_ff @(posedge i_clk) begin
          if (i_load[STAGE]) begin
            value <= value_nxt;
          end
        end
      end else begin : g_wire
        assign value = value_nxt;
      end
    end
  end

  assign o_prefix = g_level[LEVELS].value;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  if (NELEM < 2 || STAGES != (LEVELS + PER_STAGE - 1) / PER_STAGE) begin : g_stage_check
    $error("scan stage count does not match its levels");
  end

  typedef logic [NELEM-1:0][WIDTH-1:0] vector_t;

  // Running sum modulo 2^WIDTH, element by element
  function automatic vector_t running_sum(vector_t value);
    vector_t             prefix;
    logic    [WIDTH-1:0] sum;
    sum = '0;
    for (int e = 0; e < NELEM; e++) begin
      sum       = sum + value[e];
      prefix[e] = sum;
    end
    return prefix;
  endfunction

  // The loads are a chain, so the word leaving the last stage entered STAGES
  // clocks before
  for (genvar s = 1; s < STAGES; s++) begin : g_chain
    a_chain :
    assert property (@(posedge i_clk) i_load[s] |-> $past(i_load[s-1]));
  end

  a_prefix :
  assert property (@(posedge i_clk) i_load[STAGES-1] && !$isunknown(
      $past(i_value, STAGES - 1)
  ) |=> o_prefix == running_sum(
      $past(i_value, STAGES)
  ));
`endif

endmodule
