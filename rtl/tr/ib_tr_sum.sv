// =============================================================================
// ib_tr_sum.sv : pipelined adder tree
// =============================================================================

module ib_tr_sum #(
  parameter int NTERM  = 8,
  parameter int W_IN   = 8,
  parameter int W_OUT  = 16,
  parameter int GROUP  = 8,
  parameter int STAGES = 1
) (
  input  logic                               i_clk,
  input  logic        [STAGES-1:0]           i_load,
  input  logic signed [ NTERM-1:0][W_IN-1:0] i_term,
  output logic signed [ W_OUT-1:0]           o_sum
);

  // Nodes left after a number of stages
  function automatic int nodes(int stage);
    int count;
    count = NTERM;
    for (int s = 0; s < stage; s++) begin
      count = (count + GROUP - 1) / GROUP;
    end
    return count;
  endfunction

  if (nodes(STAGES) != 1) begin : g_stage_check
    $error("adder tree does not end in one node");
  end

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int NIN = nodes(s);
    localparam int NOUT = nodes(s + 1);

    logic signed [ NIN-1:0][W_OUT-1:0] node_in;
    logic signed [NOUT-1:0][W_OUT-1:0] node_sum;
    logic signed [NOUT-1:0][W_OUT-1:0] node_r;

    if (s == 0) begin : g_first
      always_comb begin
        for (int i = 0; i < NIN; i++) begin
          node_in[i] = W_OUT'(signed'(i_term[i]));
        end
      end
    end else begin : g_next
      assign node_in = g_stage[(s>0)?s-1 : 0].node_r;
    end

    // One group of up to GROUP nodes per output
    always_comb begin
      for (int g = 0; g < NOUT; g++) begin
        node_sum[g] = '0;
        for (int k = 0; k < GROUP; k++) begin
          if (g * GROUP + k < NIN) begin
            node_sum[g] += node_in[(g*GROUP+k<NIN)?g*GROUP+k : 0];
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_load[s]) begin
        node_r <= node_sum;
      end
    end
  end

  assign o_sum = g_stage[STAGES-1].node_r[0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Terms are known when the first stage takes them
  a_known :
  assert property (@(posedge i_clk) i_load[0] |-> !$isunknown(i_term));
`endif

endmodule
