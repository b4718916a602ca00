// =============================================================================
// ib_cdc_satsum.sv : count of clipped components in a word
// =============================================================================

module ib_cdc_satsum
  import ib_pkg::*;
#(
  parameter int NFLAG = 4
) (
  input  logic     [NFLAG-1:0] i_flag,
  output satword_t             o_count
);

  // ---------------------------------------------------------------------------
  // Balanced adder tree
  // ---------------------------------------------------------------------------
  localparam int LEVELS = $clog2(NFLAG);

  // Nodes at a level of the tree
  function automatic int width_at(int level);
    int count;
    count = NFLAG;
    for (int l = 0; l < level; l++) begin
      count = (count + 1) / 2;
    end
    return count;
  endfunction

  // Each level adds neighbouring pairs in place, so node i reads nodes 2i and
  // 2i + 1 before they are overwritten.
  satword_t node[NFLAG];

  always_comb begin
    for (int i = 0; i < NFLAG; i++) begin
      node[i] = satword_t'(i_flag[i]);
    end

    for (int level = 0; level < LEVELS; level++) begin
      for (int i = 0; i < NFLAG; i++) begin
        if (i < width_at(level + 1)) begin
          if (2 * i + 1 < width_at(level)) begin
            node[i] = node[2*i] + node[2*i+1];
          end else begin
            node[i] = node[2*i];
          end
        end
      end
    end
  end

  assign o_count = node[0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (NFLAG >= (1 << W_SATWORD)) begin : g_width_check
    $error("flag count does not fit the saturation word");
  end

`ifndef SYNTHESIS
  // The tree has no clock, so its check is a deferred immediate assertion
  always_comb begin
    if (!$isunknown(i_flag)) begin
      a_count :
      assert final (o_count == satword_t'($countones(i_flag)) && o_count <= satword_t'(NFLAG))
      else $error("clip count %0d for %0d raised flags", o_count, $countones(i_flag));
    end
  end
`endif

endmodule
