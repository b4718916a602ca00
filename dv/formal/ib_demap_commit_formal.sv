// =============================================================================
// ib_demap_commit_formal.sv : proof wrapper of the commit at the demapper
// =============================================================================

module ib_demap_commit_formal
  import ib_pkg::*;
  import ib_regs_pkg::*;
(
  input logic                      i_clk,
  input logic                      i_rst_n,
  input logic                      i_valid,
  input csym_t   [NPOL-1:0][S-1:0] i_data,
  input logic                      i_word_epoch,
  input logic                      i_commit,
  input dm_cfg_t                   i_new_cfg
);

  // ---------------------------------------------------------------------------
  // Register side
  // ---------------------------------------------------------------------------
  // A commit toggles the pending epoch and brings new pending settings in
  // the same clock. A commit is accepted only once a word of the pending
  // epoch has reached the unit (interface specification, section 3.1).
  logic          epoch_r = 1'b0;
  dm_cfg_t [1:0] settings_r;
  logic          seen_r;
  side_t         side;

  assign side = '{bank: 1'b0, epoch: i_word_epoch};

  ib_demap u_dut (
    .i_clk     (i_clk),
    .i_rst_n   (1'b1),
    .i_dp_rst_n(i_rst_n),
    .i_valid   (i_valid),
    .i_data    (i_data),
    .i_side    (side),
    .i_cfg     (settings_r[epoch_r]),
    .i_epoch   (epoch_r),
    .i_snr_ctl ('0),
    .o_valid   (),
    .o_data    (),
    .o_side    (),
    .o_sat     (),
    .o_snr     ()
  );

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_ff @(posedge i_clk) begin
    if (i_commit) begin
      epoch_r              <= !epoch_r;
      settings_r[!epoch_r] <= i_new_cfg;
    end
    if (!i_rst_n) seen_r <= 1'b1;
    else if (i_commit) seen_r <= 1'b0;
    else if (i_valid && i_word_epoch == epoch_r) seen_r <= 1'b1;
  end

  // Reset in the first clock, words in epoch order, no commit in reset
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_commit) assume (seen_r && i_rst_n);
    if (i_valid && seen_r) assume (i_word_epoch == epoch_r);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Every word takes every field from the commit of its own epoch. The
  // active copy is named, so that k-induction needs no window longer than a
  // commit: it holds the settings of its epoch, the pending one once a word
  // of that epoch has arrived.
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      p_active : assert (u_dut.cfg_r == settings_r[u_dut.epoch_r]);
      p_active_epoch : assert ((u_dut.epoch_r == epoch_r) == seen_r);
      if (i_valid) p_word_settings : assert (u_dut.word_cfg == settings_r[i_word_epoch]);
    end
  end

endmodule
