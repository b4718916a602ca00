// =============================================================================
// ib_regs_taps_formal.sv : proof wrapper of the tap snapshot
// =============================================================================

module ib_regs_taps_formal
  import ib_pkg::*;
  import ib_regs_pkg::*;
(
  input logic            i_clk,
  input logic            i_rst_n,
  input logic     [31:0] i_word,
  input logic            i_snap_index_wr,
  input logic            i_snap_data_rd,
  input logic            i_take,
  input eq_taps_t        i_taps
);

  logic [31:0] snap_index_word;
  logic [31:0] snap_data_word;

  ib_regs_taps u_dut (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_word           (i_word),
    .i_tap_index_wr   (1'b0),
    .i_tap_data_wr    (1'b0),
    .i_snap_index_wr  (i_snap_index_wr),
    .i_snap_data_rd   (i_snap_data_rd),
    .i_take           (i_take),
    .i_taps           (i_taps),
    .o_taps           (),
    .o_tap_index_word (),
    .o_tap_data_word  (),
    .o_snap_index_word(snap_index_word),
    .o_snap_data_word (snap_data_word)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first clock, one index access at a time
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (!(i_snap_index_wr && i_snap_data_rd));
  end

  // ---------------------------------------------------------------------------
  // Reference snapshot
  // ---------------------------------------------------------------------------
  // Every tap of the snapshot is the value of the clock of the take, and the
  // snapshot is zero from reset to the first take
  eq_taps_t taps_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) taps_r <= '0;
    else if (i_take) taps_r <= i_taps;
  end

  logic [1:0] filter;
  logic [4:0] tap;

  assign filter = snap_index_word[9:8];
  assign tap    = snap_index_word[4:0];

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The snapshot registers are named, so that k-induction needs no window
  // longer than one take
  logic [3:0][EQ_TAPS-1:0] held_ok;

  for (genvar f = 0; f < 4; f++) begin : g_filter
    for (genvar t = 0; t < EQ_TAPS; t++) begin : g_tap
      assign held_ok[f][t] = u_dut.tap_snap_r[f][t] == taps_r[f][t];
    end
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      p_held : assert (&held_ok);
      if (int'(tap) < EQ_TAPS) p_snapshot : assert (snap_data_word == taps_r[filter][tap]);
    end
  end

endmodule
