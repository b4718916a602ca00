// =============================================================================
// ib_tr_gearbox_formal.sv : proof wrapper of the symbol gearbox
// =============================================================================

module ib_tr_gearbox_formal
  import ib_pkg::*;
  import ib_tr_pkg::*;
(
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic                 i_valid,
  input logic    [W_LANE-1:0] i_count,
  input tr_sym_t [ LANES-1:0] i_free
);

  // ---------------------------------------------------------------------------
  // Numbered symbols
  // ---------------------------------------------------------------------------
  // The gearbox moves symbols without reading them, so every taken symbol
  // carries its number in the order of arrival in its low bits, and the lanes
  // past the count carry free values.
  localparam int W_TAG = 8;

  typedef logic [W_TAG-1:0] tag_t;

  tag_t                in_tag_r;
  tag_t                out_tag_r;
  tr_sym_t [LANES-1:0] i_sym;

  for (genvar j = 0; j < LANES; j++) begin : g_lane
    always_comb begin
      i_sym[j] = i_free[j];
      if (j < int'(i_count)) i_sym[j][W_TAG-1:0] = in_tag_r + tag_t'(j);
    end
  end

  logic            o_valid;
  tr_sym_t [S-1:0] o_sym;
  logic            o_drop;
  logic    [  7:0] o_drop_count;

  ib_tr_gearbox u_dut (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_valid     (i_valid),
    .i_count     (i_count),
    .i_sym       (i_sym),
    .o_valid     (o_valid),
    .o_sym       (o_sym),
    .o_drop      (o_drop),
    .o_drop_count(o_drop_count)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first clock, counts of the lanes
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (int'(i_count) <= LANES);
  end

  // ---------------------------------------------------------------------------
  // Reference fill (timing recovery datasheet, section 4.1)
  // ---------------------------------------------------------------------------
  int   fill_r;
  int   arriving;
  int   taken;
  int   total;
  logic emit;

  assign arriving = i_valid ? int'(i_count) : 0;
  assign taken    = (arriving < QUEUE - fill_r) ? arriving : QUEUE - fill_r;
  assign total    = fill_r + taken;
  assign emit     = total >= S;

  logic valid_r;
  logic drop_r;
  int   drop_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r       <= 0;
      in_tag_r     <= '0;
      out_tag_r    <= '0;
      valid_r      <= 1'b0;
      drop_r       <= 1'b0;
      drop_count_r <= 0;
    end else begin
      fill_r       <= emit ? total - S : total;
      in_tag_r     <= in_tag_r + tag_t'(taken);
      valid_r      <= emit;
      drop_r       <= taken != arriving;
      drop_count_r <= arriving - taken;
      if (emit) out_tag_r <= out_tag_r + tag_t'(S);
    end
  end

  // Symbols leave numbered in sequence, so none is lost or repeated
  tag_t               word_tag_r;
  logic [      S-1:0] symbol_ok;
  logic [BACKLOG-1:0] held_ok;

  always_ff @(posedge i_clk) if (emit) word_tag_r <= out_tag_r;

  for (genvar s = 0; s < S; s++) begin : g_symbol
    assign symbol_ok[s] = o_sym[s][W_TAG-1:0] == word_tag_r + tag_t'(s);
  end

  // The backlog is named, so that k-induction needs no window longer than
  // the queue: its held symbols are the next in sequence.
  for (genvar j = 0; j < BACKLOG; j++) begin : g_held
    assign held_ok[j] = (j >= fill_r) || (u_dut.backlog_r[j][W_TAG-1:0] == out_tag_r + tag_t'(j));
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      p_fill : assert (int'(u_dut.fill_r) == fill_r);
      p_held : assert (&held_ok);
      p_numbers : assert (in_tag_r == out_tag_r + tag_t'(fill_r));
      p_valid : assert (o_valid == valid_r);
      p_drop : assert (o_drop == drop_r && int'(o_drop_count) == drop_count_r);
      if (o_valid) p_order : assert (&symbol_ok);
    end
  end

endmodule
