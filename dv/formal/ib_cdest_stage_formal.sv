// =============================================================================
// ib_cdest_stage_formal.sv : proof wrapper of the stage read count
// =============================================================================

module ib_cdest_stage_formal
  import ib_pkg::*;
  import ib_regs_pkg::*;
  import ib_cdest_pkg::*;
(
  input logic                           i_clk,
  input logic                           i_rst_n,
  input logic                           i_start,
  input cd_cfg_t                        i_cfg,
  input logic                           i_bank,
  input logic                           i_dp_rst_n,
  input logic                           i_scan_start,
  input logic                           i_swap_pending,
  input logic                           i_spec_valid,
  input cd_t       [NPOL-1:0][   N-1:0] i_spec,
  input gen_word_t [ ROW-1:0][RMAX-1:0] i_stray_words
);

  localparam int FILL_STEPS = N / FILL;
  localparam int FILL_CLOCKS = FILL_STEPS + 3;
  localparam int WRITE_STEP = N / G_COEF;
  localparam int SEG4_ROWS = NROW / 4;
  localparam int SEG7_ROWS = NROW / RMAX;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Reset is asserted in the first clock and free afterwards
  logic       first_r = 1'b1;
  logic [3:0] settle_r = '0;

  always_ff @(posedge i_clk) begin
    first_r  <= 1'b0;
    settle_r <= {settle_r[2:0], 1'b1};
  end

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // ---------------------------------------------------------------------------
  // Two copies
  // ---------------------------------------------------------------------------
  // The proof script swaps the stage read comparison of u_alt between < and
  // <=, so one of the two copies reads one row more at the end of each stage.
  // Nothing below depends on which one.
  coef_wr_t    [G_COEF-1:0] ref_wr;
  coef_wr_t    [G_COEF-1:0] alt_wr;
  cd_sts_t                  ref_sts;
  cd_sts_t                  alt_sts;
  logic signed [W_DISP-1:0] ref_scan_disp;
  logic signed [W_DISP-1:0] alt_scan_disp;

  ib_cdest u_ref (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cfg         (i_cfg),
    .i_start       (i_start),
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
    .i_rst_n       (i_rst_n),
    .i_cfg         (i_cfg),
    .i_start       (i_start),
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
  // Schedule
  // ---------------------------------------------------------------------------
  gen_state_e state;
  int         count;
  int         reads;
  logic       last_read;
  logic       first_write;

  assign state = u_ref.state_r;
  assign count = int'(u_ref.count_r);
  assign reads = u_ref.stage_reads;
  assign last_read = (state == GEN_STAGE) && (count == reads);
  assign first_write = (count == 0) && (((state == GEN_STAGE) && (u_ref.stage_r != '0)) ||
                                        ((state == GEN_WRITE) && !u_ref.pass_r));

  // Read of each copy at the last count of a stage, kept until the next stage
  // takes its own. A copy that read there writes once more in the first clock
  // of the next stage or of the first bank write pass.
  logic ref_extra_r;
  logic alt_extra_r;

  always_ff @(posedge i_clk) begin
    if (last_read) begin
      ref_extra_r <= u_ref.reading;
      alt_extra_r <= u_alt.reading;
    end
  end

  // Butterfly valid of both copies
  logic [4:0] ref_pipe;
  logic [4:0] alt_pipe;
  logic       stage_write;
  logic       ref_write;
  logic       alt_write;

  always_comb begin
    for (int k = 0; k < 5; k++) begin
      logic common;
      logic extra;
      common      = (state == GEN_STAGE) && (count >= k + 1) && (count <= reads + k);
      extra       = (state == GEN_STAGE) && (count == reads + k + 1);
      ref_pipe[k] = common || (extra && ref_extra_r);
      alt_pipe[k] = common || (extra && alt_extra_r);
    end
    stage_write = (state == GEN_STAGE) && (count >= LAT_BFLY) && (count < reads + LAT_BFLY);
    ref_write   = stage_write || (first_write && ref_extra_r);
    alt_write   = stage_write || (first_write && alt_extra_r);
  end

  // Phasor valid of both copies
  logic phasor_run;
  logic phasor_term;
  logic phasor_index;
  logic phasor_out;

  assign phasor_run   = (state == GEN_FILL) && (count < FILL_STEPS);
  assign phasor_term  = (state == GEN_FILL) && (count >= 1) && (count <= FILL_STEPS);
  assign phasor_index = (state == GEN_FILL) && (count >= 2) && (count <= FILL_STEPS + 1);
  assign phasor_out   = (state == GEN_FILL) && (count >= 3);

  // ---------------------------------------------------------------------------
  // Store rows
  // ---------------------------------------------------------------------------
  // Rows that must be equal in both copies. The store that a stage reads is
  // equal up to the last read of the shorter copy. The store that a stage
  // writes is equal in the rows taken from writes of both copies, the newest
  // rows of the chain or the last rows of each segment. The fill and the bank
  // write follow store A. All other rows may differ.
  logic [NROW-1:0] a_needed;
  logic [NROW-1:0] b_needed;
  logic [NROW-1:0] a_differ;
  logic [NROW-1:0] b_differ;

  always_comb begin
    logic [NROW-1:0] read_needed;
    logic [NROW-1:0] write_needed;
    logic [NROW-1:0] fill_rows;
    logic [NROW-1:0] chain4_rows;
    logic [NROW-1:0] chain7_rows;
    logic [NROW-1:0] seg4_rows;
    logic [NROW-1:0] seg7_rows;
    int              filled;
    int              written;

    filled  = count - (FILL_CLOCKS - FILL_STEPS);
    written = count - LAT_BFLY;
    if (filled < 0) filled = 0;
    if (written < 0) written = 0;
    if (written > reads) written = reads;

    for (int i = 0; i < NROW; i++) begin
      fill_rows[i]   = (i >= NROW - 4 * filled);
      chain4_rows[i] = (i >= NROW - 4 * written);
      chain7_rows[i] = (i >= NROW - RMAX * written);
      seg4_rows[i]   = (i % SEG4_ROWS >= SEG4_ROWS - written);
      seg7_rows[i]   = (i % SEG7_ROWS >= SEG7_ROWS - written);
    end

    read_needed = (count <= reads) ? '1 : '0;
    if (u_ref.stage_dit) write_needed = u_ref.stage_radix7 ? seg7_rows : seg4_rows;
    else write_needed = u_ref.stage_radix7 ? chain7_rows : chain4_rows;

    a_needed = '0;
    b_needed = '0;
    unique case (state)
      GEN_FILL:  a_needed = fill_rows;
      GEN_STAGE: begin
        a_needed = u_ref.read_a ? read_needed : write_needed;
        b_needed = u_ref.read_a ? write_needed : read_needed;
      end
      GEN_WRITE: a_needed = '1;
      default:   ;
    endcase
  end

  always_comb begin
    for (int i = 0; i < NROW; i++) begin
      a_differ[i] = (u_ref.u_store_a.rows_r[i] != u_alt.u_store_a.rows_r[i]);
      b_differ[i] = (u_ref.u_store_b.rows_r[i] != u_alt.u_store_b.rows_r[i]);
    end
  end

  // ---------------------------------------------------------------------------
  // Equal outputs
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!first_r) begin
      p_sts : assert (ref_sts == alt_sts);
      p_scan_disp : assert (ref_scan_disp == alt_scan_disp);
      p_read : assert (!(u_ref.reading && u_alt.reading) || (u_ref.bfly_in == u_alt.bfly_in));
    end
  end

  // The bank takes a write only while valid is asserted, so the other fields
  // are compared only then.
  for (genvar i = 0; i < G_COEF; i++) begin : g_wr
    always_ff @(posedge i_clk) begin
      if (!first_r) begin
        p_wr_valid : assert (ref_wr[i].valid == alt_wr[i].valid);
        p_wr : assert (!ref_wr[i].valid || (ref_wr[i] == alt_wr[i]));
      end
    end
  end

  // The read count pipeline has no reset, so each stage is compared once it
  // holds a count from after the reset.
  for (genvar k = 0; k < 3; k++) begin : g_factor
    always_ff @(posedge i_clk) begin
      if (settle_r[k+1]) begin
        p_factor_count : assert (u_ref.read_count_r[k] == u_alt.read_count_r[k]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // Equal control on its schedule, pipelines as the schedule fills them, and
  // the store rows listed above
  always_ff @(posedge i_clk) begin
    p_settle : assert ((first_r == (settle_r == '0)) && ((settle_r & (settle_r + 1'b1)) == '0));
    if (!first_r) begin
      p_state :
      assert ((u_ref.state_r == u_alt.state_r) && (u_ref.count_r == u_alt.count_r) &&
              (u_ref.stage_r == u_alt.stage_r) && (u_ref.pass_r == u_alt.pass_r) &&
              (u_ref.bank_r == u_alt.bank_r) && (u_ref.window_r == u_alt.window_r) &&
              (u_ref.clamp_r == u_alt.clamp_r) && (u_ref.disp_used_r == u_alt.disp_used_r) &&
              (u_ref.busy_r == u_alt.busy_r) && (u_ref.swap_r == u_alt.swap_r) &&
              (u_ref.write_r == u_alt.write_r) && (u_ref.clamp_out_r == u_alt.clamp_out_r));
      p_schedule :
      assert ((state inside {GEN_IDLE, GEN_INIT, GEN_FILL, GEN_STAGE, GEN_WRITE, GEN_SWAP}) &&
              (int'(u_ref.stage_r) < 2 * NSTAGE) &&
              ((state != GEN_FILL) || (count < FILL_CLOCKS)) &&
              ((state != GEN_STAGE) || (count < reads + LAT_BFLY)) &&
              ((state != GEN_WRITE) || (count < WRITE_STEP)));
      p_bfly_valid :
      assert ((u_ref.u_bfly.valid_r == ref_pipe) && (u_alt.u_bfly.valid_r == alt_pipe) &&
              (u_ref.bfly_valid == ref_write) && (u_alt.bfly_valid == alt_write));
      p_phasor_valid :
      assert ((u_ref.u_phasor.run_r == phasor_run) && (u_alt.u_phasor.run_r == phasor_run) &&
              (!phasor_run || (int'(u_ref.u_phasor.step_count_r) == count)) &&
              (!phasor_run || (int'(u_alt.u_phasor.step_count_r) == count)) &&
              (u_ref.u_phasor.term_valid_r == phasor_term) &&
              (u_alt.u_phasor.term_valid_r == phasor_term) &&
              (u_ref.u_phasor.index_valid_r == phasor_index) &&
              (u_alt.u_phasor.index_valid_r == phasor_index) &&
              (u_ref.fill_valid == phasor_out) && (u_alt.fill_valid == phasor_out));
      p_store_rows : assert (((a_differ & a_needed) == '0) && ((b_differ & b_needed) == '0));
    end
  end

  // ---------------------------------------------------------------------------
  // Followed bits
  // ---------------------------------------------------------------------------
  // No control signal of ib_cdest reads a store or butterfly word, and every
  // word moves whole, so each bit position moves as every other one does. With
  // FOLLOW_BITS the proof follows bit 0 of each real and imaginary part and
  // holds the other bits at zero, which keeps the run at N = 448 within its
  // time.
`ifdef FOLLOW_BITS
  localparam gen_word_t FOLLOWED = '{im: W_GEN'(1), re: W_GEN'(1)};

  logic stores_followed;

  assign stores_followed = ((u_ref.u_store_a.rows_r & ~{N{FOLLOWED}}) == '0) &&
      ((u_ref.u_store_b.rows_r & ~{N{FOLLOWED}}) == '0) &&
      ((u_alt.u_store_a.rows_r & ~{N{FOLLOWED}}) == '0) &&
      ((u_alt.u_store_b.rows_r & ~{N{FOLLOWED}}) == '0);

  always_comb begin
    assume ((u_ref.fill_rows & ~{(4 * ROW) {FOLLOWED}}) == '0);
    assume ((u_ref.bfly_out & ~{(ROW * RMAX) {FOLLOWED}}) == '0);
    assume ((i_stray_words & ~{(ROW * RMAX) {FOLLOWED}}) == '0);
    if (first_r) assume (stores_followed);
  end

  always_ff @(posedge i_clk) begin
    p_followed : assert (stores_followed);
  end
`endif

endmodule
