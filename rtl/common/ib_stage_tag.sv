// =============================================================================
// ib_stage_tag.sv : word valid and window tags per pipeline stage
// =============================================================================

module ib_stage_tag #(
  parameter int DEPTH = 1
) (
  input  logic           i_clk,
  input  logic           i_rst_n,
  input  logic           i_load,
  input  logic           i_first,
  input  logic           i_last,
  output logic [DEPTH:0] o_load,
  output logic [DEPTH:0] o_first,
  output logic [DEPTH:0] o_last
);

  logic [DEPTH-1:0] load_r;
  logic [DEPTH-1:0] first_r;
  logic [DEPTH-1:0] last_r;

  // Stage 0 is the input itself, and its tags are not qualified by the load.
  // Later stages carry a tag only with a word.
  assign o_load  = {load_r, i_load};
  assign o_first = {first_r, i_first};
  assign o_last  = {last_r, i_last};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r  <= '0;
      first_r <= '0;
      last_r  <= '0;
    end else begin
      load_r  <= o_load[DEPTH-1:0];
      first_r <= o_first[DEPTH-1:0] & o_load[DEPTH-1:0];
      last_r  <= o_last[DEPTH-1:0] & o_load[DEPTH-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (DEPTH < 1) begin : g_depth_check
    $error("a stage tag pipeline needs at least one register stage");
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); a_tag_with_word :
  assert property (((first_r | last_r) & ~load_r) == '0);

  for (genvar d = 1; d <= DEPTH; d++) begin : g_stage_check
    a_load_moves :
    assert property ($past(i_rst_n) |-> o_load[d] == $past(o_load[d-1]));

    a_first_moves :
    assert property ($past(i_rst_n) |-> o_first[d] == $past(o_first[d-1] && o_load[d-1]));

    a_last_moves :
    assert property ($past(i_rst_n) |-> o_last[d] == $past(o_last[d-1] && o_load[d-1]));
  end
`endif

endmodule
