// =============================================================================
// ib_regs_shadow_formal.sv : proof wrapper of the commit of shadowed words
// =============================================================================

module ib_regs_shadow_formal
  import ib_pkg::*;
  import ib_regs_pkg::*;
(
  input logic          i_clk,
  input logic          i_rst_n,
  input logic [AW-1:0] i_paddr,
  input logic          i_write,
  input logic [  31:0] i_word,
  input logic          i_commit
);

  dp_cfg_t cfg;

  ib_regs_shadow u_dut (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_paddr         (i_paddr),
    .i_write         (i_write),
    .i_word          (i_word),
    .i_commit        (i_commit),
    .o_hit           (),
    .o_word          (),
    .o_cfg           (cfg),
    .o_irq_enable_nxt(),
    .o_cd_disp       (),
    .o_scan_cfg      (),
    .o_scan_base     (),
    .o_acq_ctrl      (),
    .o_lock_cfg      ()
  );

  // ---------------------------------------------------------------------------
  // Reset in the first clock
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // ---------------------------------------------------------------------------
  // Staging words at each commit
  // ---------------------------------------------------------------------------
  // The configuration is wired from the pending words alone, so a commit is
  // atomic when every pending word takes its staging word in one clock and
  // no pending word moves in any other clock.
  localparam int NSHADOW = 23;

  logic    [NSHADOW-1:0][31:0] committed_r;
  logic    [NSHADOW-1:0][31:0] pending_r;
  logic                        commit_seen_r;
  logic                        commit_r;
  logic                        checked_r;
  dp_cfg_t                     cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) commit_seen_r <= 1'b0;
    else if (i_commit) commit_seen_r <= 1'b1;
    if (i_commit) committed_r <= u_dut.stage_r;
    pending_r <= u_dut.pending_r;
    commit_r  <= i_commit;
    cfg_r     <= cfg;
    checked_r <= started_r && i_rst_n;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n && commit_seen_r) begin
      p_all_new : assert (u_dut.pending_r == committed_r);
    end
    if (checked_r && i_rst_n && !commit_r) begin
      p_all_old : assert (u_dut.pending_r == pending_r && cfg == cfg_r);
    end
  end

endmodule
