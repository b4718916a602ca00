// =============================================================================
// ib_cpr_window.sv : fine window sums of one segment
// =============================================================================

module ib_cpr_window
  import ib_pkg::*;
  import ib_cpr_pkg::*;
(
  input logic i_clk,

  // Stage loads: prefix stages, then the window difference
  input logic [PREFIX_STAGES:0] i_load,

  input  met_t [SPAN-1:0][BPS_FINE-1:0] i_metric,
  output sum_t [ SEG-1:0][BPS_FINE-1:0] o_sum
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int LOAD_WINDOW = PREFIX_STAGES;

  typedef logic [W_PREFIX-1:0] prefix_t;

  // ---------------------------------------------------------------------------
  // Prefix sums per fine phase
  // ---------------------------------------------------------------------------
  prefix_t [BPS_FINE-1:0][SPAN-1:0] prefix;

  for (genvar j = 0; j < BPS_FINE; j++) begin : g_phase
    prefix_t [SPAN-1:0] leaf;

    for (genvar b = 0; b < SPAN; b++) begin : g_leaf
      assign leaf[b] = prefix_t'(i_metric[b][j]);
    end

    ib_cpr_scan #(
      .NELEM    (SPAN),
      .WIDTH    (W_PREFIX),
      .PER_STAGE(PREFIX_PER_STAGE),
      .STAGES   (PREFIX_STAGES)
    ) u_scan (
      .i_clk   (i_clk),
      .i_load  (i_load[PREFIX_STAGES-1:0]),
      .i_value (leaf),
      .o_prefix(prefix[j])
    );
  end

  // ---------------------------------------------------------------------------
  // Window difference
  // ---------------------------------------------------------------------------
  // The window of centre i covers span symbols i to i + BPS_WINDOW - 1.
  sum_t [SEG-1:0][BPS_FINE-1:0] sum_nxt;
  sum_t [SEG-1:0][BPS_FINE-1:0] sum_r;

  always_comb begin
    for (int i = 0; i < SEG; i++) begin
      for (int j = 0; j < BPS_FINE; j++) begin
        if (i == 0) begin
          sum_nxt[i][j] = sum_t'(prefix[j][BPS_WINDOW-1]);
        end else begin
          sum_nxt[i][j] = sum_t'(prefix[j][i+BPS_WINDOW-1] - prefix[j][i-1]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load[LOAD_WINDOW]) begin
      sum_r <= sum_nxt;
    end
  end

  assign o_sum = sum_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  if (W_PREFIX < $clog2(
          SPAN * MET_ZERO + 1
      ) || W_SUM < $clog2(
          BPS_WINDOW * MET_ZERO + 1
      )) begin : g_width_check
    $error("window sum widths too small");
  end

  // A window sum never exceeds 32 largest metrics, so the prefix difference
  // did not lose a carry
  for (genvar i = 0; i < SEG; i++) begin : g_range
    for (genvar j = 0; j < BPS_FINE; j++) begin : g_phase
      a_sum_range :
      assert property (@(posedge i_clk)
        i_load[LOAD_WINDOW] |->
          (prefix[j][i+BPS_WINDOW-1] - ((i == 0) ? '0 : prefix[j][(i+SPAN-1)%SPAN]))
            <= W_PREFIX'(BPS_WINDOW * MET_ZERO));
    end
  end
`endif

endmodule
