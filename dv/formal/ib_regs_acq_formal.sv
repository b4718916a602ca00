// =============================================================================
// ib_regs_acq_formal.sv : proof wrapper of the acquisition sequencer
// =============================================================================

module ib_regs_acq_formal
  import ib_pkg::*;
  import ib_regs_pkg::*;
(
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic                 i_dp_active_nxt,
  input acq_ctrl_t            i_cfg,
  input logic                 i_scan_sel,
  input logic                 i_src_gen,
  input logic                 i_cdc_word,
  input logic                 i_tone_valid,
  input logic                 i_sep,
  input logic                 i_singular,
  input logic                 i_eq_word,
  input logic                 i_snr_word,
  input logic                 i_restart,
  input logic                 i_auto_reacq,
  input logic      [NPOL-1:0] i_loss,
  input logic      [NPOL-1:0] i_lock,
  input logic                 i_host_scan,
  input logic                 i_gen_free,
  input logic                 i_swap_done
);

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The datapath state follows its next value by one clock. A scan runs two
  // clocks and reports its end in the third, whether the sequencer or the
  // host started it.
  logic       dp_active_r;
  logic       scan_start;
  logic       scan_started_r;
  logic [1:0] scan_left_r;
  logic       scan_busy;
  logic       scan_done;

  assign scan_busy = scan_left_r != 2'd0;
  assign scan_done = scan_left_r == 2'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dp_active_r    <= 1'b0;
      scan_started_r <= 1'b0;
      scan_left_r    <= '0;
    end else begin
      dp_active_r    <= i_dp_active_nxt;
      scan_started_r <= scan_start || (i_host_scan && !scan_busy && !scan_started_r);
      if (scan_started_r) scan_left_r <= 2'd3;
      else if (scan_busy) scan_left_r <= scan_left_r - 2'd1;
    end
  end

  logic       [3:0] state_word;
  acq_state_e       state;
  logic             start;

  assign state = acq_state_e'(state_word);

  ib_regs_acq u_dut (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_dp_active    (dp_active_r),
    .i_dp_active_nxt(i_dp_active_nxt),
    .i_cfg          (i_cfg),
    .i_scan_sel     (i_scan_sel),
    .i_src_gen      (i_src_gen),
    .i_cdc_word     (i_cdc_word),
    .i_tone_valid   (i_tone_valid),
    .i_sep          (i_sep),
    .i_singular     (i_singular),
    .i_eq_word      (i_eq_word),
    .i_snr_word     (i_snr_word),
    .i_restart      (i_restart),
    .i_auto_reacq   (i_auto_reacq),
    .i_loss         (i_loss),
    .i_lock         (i_lock),
    .i_scan_busy    (scan_busy),
    .i_scan_started (scan_started_r),
    .i_scan_done    (scan_done),
    .i_gen_free     (i_gen_free),
    .i_swap_done    (i_swap_done),
    .o_state        (state_word),
    .o_start        (start),
    .o_detect       (),
    .o_gen_start    (),
    .o_scan_start   (scan_start),
    .o_window_ok    (),
    .o_run          (),
    .o_acq_ctl      (),
    .o_snr_ctl      ()
  );

  // ---------------------------------------------------------------------------
  // Assumptions
  // ---------------------------------------------------------------------------
  // A small settle count held, a compensator output word in every second clock at least, the
  // generator free in every second clock at least, and a swap that completes
  // in the third clock of BANK at the latest
  logic       started_r = 1'b0;
  logic       cdc_word_r;
  logic       gen_free_r;
  logic [3:0] clocks_r;
  logic [3:0] clocks;
  logic [7:0] settle_r;

  always_ff @(posedge i_clk) begin
    started_r  <= 1'b1;
    settle_r   <= i_cfg.settle;
    cdc_word_r <= i_cdc_word;
    gen_free_r <= i_gen_free;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (i_cfg.settle <= 8'd3);
    if (started_r) assume (i_cfg.settle == settle_r);
    if (started_r) assume (i_cdc_word || cdc_word_r);
    if (started_r) assume (i_gen_free || gen_free_r);
    if (state == ACQ_BANK && clocks >= 4'd2) assume (i_swap_done);
  end

  // ---------------------------------------------------------------------------
  // Clocks in the present state
  // ---------------------------------------------------------------------------
  acq_state_e       state_r;
  logic             start_r;
  logic             entered;
  logic       [3:0] words;
  logic       [3:0] words_r;

  // Clocks and compensator words since the entry, before the present clock
  assign entered = state != state_r || start_r;
  assign clocks  = entered ? 4'd0 : clocks_r + 4'(clocks_r != 4'hF);
  assign words   = entered ? 4'd0 : words_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= ACQ_IDLE;
      start_r  <= 1'b0;
      clocks_r <= '0;
      words_r  <= '0;
    end else begin
      state_r  <= state;
      start_r  <= start;
      clocks_r <= clocks;
      words_r  <= words + 4'(i_cdc_word && words != 4'hF);
    end
  end

  // Successors of each state (interface specification, section 3.4). Every
  // state may return to IDLE or restart in SETTLE.
  function automatic bit legal(acq_state_e from, acq_state_e to);
    if (to == from || to == ACQ_IDLE || to == ACQ_SETTLE) return 1'b1;
    case (from)
      ACQ_SETTLE: return to inside {ACQ_SCAN, ACQ_GEN, ACQ_TRACK};
      ACQ_SCAN:   return to inside {ACQ_BANK, ACQ_TRACK};
      ACQ_GEN:    return to inside {ACQ_BANK, ACQ_TRACK};
      ACQ_BANK:   return to == ACQ_TRACK;
      ACQ_TRACK:  return to == ACQ_LOCKED;
      ACQ_LOCKED: return to == ACQ_TRACK;
      default:    return 1'b0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // SETTLE is left in the clock after its SETTLE-th word, and at once for a
  // SETTLE of 0. Bounds in clocks from the entry to a state: SETTLE 2 SETTLE,
  // SCAN 9, GEN 2 and BANK 3.
  logic checked_r = 1'b0;

  always_ff @(posedge i_clk) checked_r <= started_r && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (checked_r && i_rst_n) begin
      p_step : assert (legal(state_r, state));
      p_settle_words : assert (state != ACQ_SETTLE || clocks == 4'd0 || 8'(words) < i_cfg.settle);
      if (state_r == ACQ_SETTLE && state != ACQ_SETTLE && state != ACQ_IDLE && !start_r) begin
        p_settle_done : assert (8'(words_r) >= i_cfg.settle);
      end
      p_settle_bound : assert (state != ACQ_SETTLE || 32'(clocks) <= 2 * 32'(i_cfg.settle));
      p_scan_bound : assert (state != ACQ_SCAN || clocks <= 4'd9);
      p_gen_bound : assert (state != ACQ_GEN || clocks <= 4'd2);
      p_bank_bound : assert (state != ACQ_BANK || clocks <= 4'd3);
    end
  end

endmodule
