// =============================================================================
// ib_cdest_stage_formal.sv : proof wrapper of the stage read count
// =============================================================================

module ib_cdest_stage_formal
  import ib_pkg::*;
  import ib_regs_pkg::*;
  import ib_cdest_pkg::*;
(
  input logic                           i_clk,
  input cd_cfg_t                        i_cfg,
  input logic                           i_bank,
  input logic                           i_dp_rst_n,
  input logic                           i_scan_start,
  input logic                           i_swap_pending,
  input logic                           i_spec_valid,
  input cd_t       [NPOL-1:0][   N-1:0] i_spec,
  input gen_word_t [ ROW-1:0][RMAX-1:0] i_stray_words
);

  // ---------------------------------------------------------------------------
  // Reset and start
  // ---------------------------------------------------------------------------
  // Reset in the first clock and a start request held high. Every estimate
  // then runs the same schedule back to back, and the schedule is fixed in
  // each clock, which keeps the unrolled model small.
  logic          started_r = 1'b0;
  logic    [3:0] settle_r = '0;
  logic          rst_n;
  cd_cfg_t       cfg;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    settle_r  <= {settle_r[2:0], started_r};
  end

  assign rst_n = started_r;

  always_comb begin
    cfg         = i_cfg;
    cfg.src_gen = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Two copies
  // ---------------------------------------------------------------------------
  // The proof script swaps the stage read comparison of u_alt between < and
  // <=, so one of the two copies reads one row more at the end of each stage.
  coef_wr_t    [G_COEF-1:0] ref_wr;
  coef_wr_t    [G_COEF-1:0] alt_wr;
  cd_sts_t                  ref_sts;
  cd_sts_t                  alt_sts;
  logic signed [W_DISP-1:0] ref_scan_disp;
  logic signed [W_DISP-1:0] alt_scan_disp;

  ib_cdest u_ref (
    .i_clk         (i_clk),
    .i_rst_n       (rst_n),
    .i_cfg         (cfg),
    .i_start       (1'b1),
    .i_bank        (i_bank),
    .o_wr          (ref_wr),
    .o_sts         (ref_sts),
    .i_dp_rst_n    (i_dp_rst_n),
    .i_scan_start  (i_scan_start),
    .i_swap_pending(i_swap_pending),
    .i_spec_valid  (i_spec_valid),
    .i_spec        (i_spec),
    .o_scan_disp   (ref_scan_disp)
  );

  ib_cdest u_alt (
    .i_clk         (i_clk),
    .i_rst_n       (rst_n),
    .i_cfg         (cfg),
    .i_start       (1'b1),
    .i_bank        (i_bank),
    .o_wr          (alt_wr),
    .o_sts         (alt_sts),
    .i_dp_rst_n    (i_dp_rst_n),
    .i_scan_start  (i_scan_start),
    .i_swap_pending(i_swap_pending),
    .i_spec_valid  (i_spec_valid),
    .i_spec        (i_spec),
    .o_scan_disp   (alt_scan_disp)
  );

  // ---------------------------------------------------------------------------
  // Butterfly words of the second copy
  // ---------------------------------------------------------------------------
  // The script cuts the butterfly words of both copies. u_ref takes free words,
  // and u_alt takes the same words in every clock where both copies write and
  // free words otherwise. The script also checks that the butterfly words
  // depend on no valid, no reset and no feedback. Words enter only its input
  // register, so its output follows from the words read six clocks before and
  // from the stage and factor inputs, and p_read, p_state and p_factor_count
  // show those equal for every write of both copies.
  gen_word_t [ROW-1:0][RMAX-1:0] alt_bfly_words;

  assign alt_bfly_words = (u_ref.bfly_valid && u_alt.bfly_valid) ? u_ref.bfly_out : i_stray_words;

  // ---------------------------------------------------------------------------
  // Followed bits
  // ---------------------------------------------------------------------------
  // No control signal of ib_cdest reads a store or butterfly word, and every
  // word moves whole, so each bit position moves as every other one does. With
  // FOLLOW_BITS the proof follows bit 0 of each real and imaginary part and
  // holds the other bits at zero, which keeps the run within its time.
`ifdef FOLLOW_BITS
  localparam gen_word_t FOLLOWED = '{im: W_GEN'(1), re: W_GEN'(1)};

  always_comb begin
    assume ((u_ref.fill_rows & ~{(4 * ROW) {FOLLOWED}}) == '0);
    assume ((u_ref.bfly_out & ~{(ROW * RMAX) {FOLLOWED}}) == '0);
    assume ((i_stray_words & ~{(ROW * RMAX) {FOLLOWED}}) == '0);
    if (!started_r) begin
      assume ((u_ref.u_store_a.rows_r & ~{N{FOLLOWED}}) == '0);
      assume ((u_ref.u_store_b.rows_r & ~{N{FOLLOWED}}) == '0);
      assume ((u_alt.u_store_a.rows_r & ~{N{FOLLOWED}}) == '0);
      assume ((u_alt.u_store_b.rows_r & ~{N{FOLLOWED}}) == '0);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Equal outputs
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (started_r) begin
      p_sts : assert (ref_sts == alt_sts);
      p_scan_disp : assert (ref_scan_disp == alt_scan_disp);
      p_state :
      assert ((u_ref.state_r == u_alt.state_r) && (u_ref.count_r == u_alt.count_r) &&
              (u_ref.stage_r == u_alt.stage_r) && (u_ref.window_r == u_alt.window_r));
      p_read : assert (!(u_ref.reading && u_alt.reading) || (u_ref.bfly_in == u_alt.bfly_in));
    end
    if (settle_r[3]) begin
      p_factor_count : assert (u_ref.read_count_r == u_alt.read_count_r);
    end
  end

  // The bank takes a write only while valid is asserted, so the other fields
  // are compared only then.
  for (genvar i = 0; i < G_COEF; i++) begin : g_wr
    always_ff @(posedge i_clk) begin
      if (started_r) begin
        p_wr_valid : assert (ref_wr[i].valid == alt_wr[i].valid);
        p_wr : assert (!ref_wr[i].valid || (ref_wr[i] == alt_wr[i]));
      end
    end
  end

endmodule
