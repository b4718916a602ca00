// =============================================================================
// ib_eq_adapt.sv : equalizer taps, LMS update and mode control
// =============================================================================

module ib_eq_adapt
  import ib_pkg::*;
  import ib_regs_pkg::*;
#(
  parameter int TAPS   = 15,
  parameter int NGRAD  = 4,
  parameter int W_ERR  = 16,
  parameter int NSTAGE = 11
) (
  input logic i_clk,
  input logic i_rst_n,

  // Input word and stage valids of the words in flight
  input logic              i_valid,
  input logic              i_word_epoch,
  input logic [NSTAGE-1:0] i_stage,

  // Settings, tap window and acquisition control
  input eq_cfg_t  i_cfg,
  input logic     i_epoch,
  input eq_taps_t i_taps,
  input acq_ctl_t i_acq,

  // Gradient lanes
  input  logic signed [W_ERR+W_SYM+WE:0] i_term      [NGRAD][NPOL][NPOL][TAPS][2],
  input  logic        [     2*W_SYM-1:0] i_power     [NGRAD][NPOL],
  input  logic signed [       W_ERR-1:0] i_rde_error [    4][NPOL],
  input  logic        [          2*WE:0] i_in_power  [    4],
  input  ce_t                            i_on_time   [NGRAD][NPOL],
  output logic        [             2:0] o_start,
  output logic                           o_rde,
  output logic signed [     2*W_SYM+1:0] o_offset    [    4],
  output logic        [     2*W_SYM-1:0] o_split_low,
  output logic        [     2*W_SYM-1:0] o_split_high,

  // Taps to the lanes and to the register side
  output tap_operand_t o_operands[2*NPOL][TAPS],
  output eq_taps_t     o_taps,
  output eq_sts_t      o_sts
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int NFILTER = 2 * NPOL;
  localparam int CENTRE = (TAPS - 1) / 2;
  localparam int W_TERM = W_ERR + W_SYM + WE + 1;
  localparam int NLEAF = NGRAD + 1;  // with the rounding leaf
  localparam int GROUP = 8;
  localparam int NGROUP = (NLEAF + GROUP - 1) / GROUP;
  localparam int W_GRAD = W_TERM + $clog2(NLEAF) + 1;
  localparam int W_FULL = W_GRAD + 2;
  // 12, 13 and 14 at N = 64, 256 and 448
  localparam int SHIFT_LMS = LOG2_SYM_UNIT + 5 + ($clog2(NGRAD) + 1) / 2;
  localparam int EST_SHIFT = 10 - $clog2(NGRAD);  // 8, 6, 5 at N = 64, 256, 448
  localparam int W_WORD = 15;  // word count of the check
  localparam int NLAG = TAPS;
  localparam int SING_LAT = 9 + NLAG;
  localparam int W_BUSY = $clog2(NLAG);
  localparam int UPD_LAT = 11;
  localparam int W_OFFSET = 2 * W_SYM + 2;
  localparam int W_SPLIT = 2 * W_SYM;

  localparam logic [W_TAP-1:0] TAP_ONE = W_TAP'(1) << (W_TAP - 2);
  localparam logic signed [W_FULL-1:0] TAP_MAX = W_FULL'((1 << (W_TAP - 1)) - 1);
  localparam logic signed [W_FULL-1:0] TAP_MIN = -W_FULL'(1 << (W_TAP - 1));
  localparam logic signed [W_OFFSET-1:0] OFFSET_HALF = W_OFFSET'(1) <<< (SYM_POWER_SHIFT - 1);

  // Filter operand rounding
  localparam int OP_DROP = W_TAP - W_TAP_OP;
  localparam int W_ROUND = W_FULL + 1;
  localparam int W_ROUNDED = W_ROUND - OP_DROP;
  localparam logic signed [W_ROUND-1:0] OP_HALF = W_ROUND'(1) <<< (OP_DROP - 1);
  localparam logic signed [W_ROUNDED-1:0] OP_MAX = W_ROUNDED'((1 << (W_TAP_OP - 1)) - 1);
  localparam logic signed [W_ROUNDED-1:0] OP_MIN = -W_ROUNDED'(1 << (W_TAP_OP - 1));

  // Error modes as reported
  localparam logic [1:0] MODE_CMA = 2'd1;
  localparam logic [1:0] MODE_RDE = 2'd2;

  typedef logic [1:0][W_TAP-1:0] tap_t;
  typedef logic signed [W_TERM-1:0] term_t;
  typedef logic signed [W_GRAD-1:0] grad_t;

  if (NSTAGE < UPD_LAT || NGROUP > 4) begin : g_stage_check
    $error("adaptation pipeline does not fit its stages");
  end

  // ---------------------------------------------------------------------------
  // Active settings and tap events
  // ---------------------------------------------------------------------------
  eq_cfg_t cfg_r;
  logic    epoch_r;
  logic    load;
  logic    restart;
  logic    lock_loss;
  logic    load_flag;
  logic    discard;
  logic    sing_fire;
  logic    start_fire;
  logic    update_fire;
  logic    hold;
  logic    pending_r;
  logic    pending_nxt;
  logic    est_flag;
  logic    rewrite;

  assign load      = i_valid && (i_word_epoch != epoch_r);
  assign restart   = i_acq.restart;
  assign lock_loss = i_acq.lock_loss;
  assign load_flag = load ? i_cfg.load_taps : cfg_r.load_taps;
  assign est_flag  = load ? i_cfg.est : cfg_r.est;
  assign hold      = cfg_r.freeze || !i_acq.eq_run || pending_r;
  assign discard   = restart || load || start_fire || sing_fire;
  assign rewrite   = restart || (load && i_cfg.load_taps) || start_fire || sing_fire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r   <= i_cfg;
      epoch_r <= i_epoch;
    end else if (load) begin
      cfg_r   <= i_cfg;
      epoch_r <= i_word_epoch;
    end
  end

  // Radius constants on the squared symbol scale, one clock behind the settings
  logic signed [W_OFFSET-1:0] offset_r     [4];
  logic        [ W_SPLIT-1:0] split_low_r;
  logic        [ W_SPLIT-1:0] split_high_r;

  always_ff @(posedge i_clk) begin
    offset_r[0] <= OFFSET_HALF - (W_OFFSET'(cfg_r.cma_r2) <<< SYM_POWER_SHIFT);
    for (int j = 0; j < 3; j++) begin
      offset_r[j+1] <= OFFSET_HALF - (W_OFFSET'(cfg_r.rde_r2[j]) <<< SYM_POWER_SHIFT);
    end
    split_low_r <= (W_SPLIT'(cfg_r.rde_r2[0]) + W_SPLIT'(cfg_r.rde_r2[1])) << (SYM_POWER_SHIFT - 1);
    split_high_r <= (W_SPLIT'(cfg_r.rde_r2[1]) + W_SPLIT'(cfg_r.rde_r2[2])) << (SYM_POWER_SHIFT - 1);
  end

  assign o_offset     = offset_r;
  assign o_split_low  = split_low_r;
  assign o_split_high = split_high_r;

  // ---------------------------------------------------------------------------
  // Start lane and word count
  // ---------------------------------------------------------------------------
  // The word count runs modulo 2^15 on purpose. Every check period 2^SING_K
  // divides that modulus, so the wrap keeps the checks evenly spaced.
  logic [       2:0] start_next_r;
  logic [       2:0] start_r;
  logic [W_WORD-1:0] word_r;
  logic [       3:0] sing_k;
  logic [W_WORD-1:0] sing_mask;
  logic              check_start;
  logic [W_BUSY-1:0] busy_r;

  // A check that is due while the one before still forms its lag products
  // is skipped.
  assign sing_k      = load ? i_cfg.sing_k : cfg_r.sing_k;
  assign sing_mask   = W_WORD'((32'(1) << sing_k) - 1);
  assign check_start = i_valid && ((word_r & sing_mask) == sing_mask) && (busy_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else if (check_start) begin
      busy_r <= W_BUSY'(NLAG - 1);
    end else if (busy_r != '0) begin
      busy_r <= busy_r - W_BUSY'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_next_r <= '0;
      start_r      <= '0;
      word_r       <= '0;
    end else if (i_valid) begin
      start_r      <= start_next_r;
      start_next_r <= (start_next_r == 3'd6) ? 3'd0 : start_next_r + 3'd1;
      word_r       <= word_r + W_WORD'(1);
    end
  end

  assign o_start = start_r;

  // ---------------------------------------------------------------------------
  // Words in flight
  // ---------------------------------------------------------------------------
  // Bit j is set for a kept word that entered j clocks ago. An event that
  // rewrites the taps or the settings clears every word behind the one that
  // enters with it. Bit j of run_r is set for a word that entered with the
  // equalizer released, discarded or not.
  logic [ UPD_LAT-1:0] live_r;
  logic [ UPD_LAT-1:0] run_r;
  logic [SING_LAT-1:0] check_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r  <= '0;
      run_r   <= '0;
      check_r <= '0;
    end else begin
      live_r[0]  <= i_valid;
      run_r      <= {run_r[UPD_LAT-2:0], i_valid && i_acq.eq_run};
      check_r[0] <= check_start;
      for (int j = 1; j < UPD_LAT; j++) begin
        live_r[j] <= live_r[j-1] && !discard;
      end
      for (int j = 1; j < SING_LAT; j++) begin
        check_r[j] <= check_r[j-1] && !discard;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error mode
  // ---------------------------------------------------------------------------
  // Error mode and step gear travel with their word from stage 7 to 10
  typedef struct packed {
    logic       rde;
    logic [1:0] gear;
  } word_mode_t;

  logic             state_rde;
  logic             state_rde_nxt;
  logic             rde_now;
  logic       [1:0] gear_now;
  word_mode_t       mode_word_r   [7:10];

  // Mode 1 holds CMA, mode 2 holds RDE, the others follow the switch
  function automatic logic mode_rde(logic [1:0] mode, logic switched);
    case (mode)
      2'd1:    return 1'b0;
      2'd2:    return 1'b1;
      default: return switched;
    endcase
  endfunction

  assign rde_now = mode_rde(cfg_r.mode, state_rde);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 7; j <= 10; j++) begin
        mode_word_r[j] <= '0;
      end
    end else begin
      if (i_stage[6]) mode_word_r[7] <= '{rde: rde_now, gear: gear_now};
      if (i_stage[7]) mode_word_r[8] <= mode_word_r[7];
      if (i_stage[8]) mode_word_r[9] <= mode_word_r[8];
      if (i_stage[9]) mode_word_r[10] <= mode_word_r[9];
    end
  end

  assign o_rde = rde_now;

  // ---------------------------------------------------------------------------
  // Gradient sums
  // ---------------------------------------------------------------------------
  logic  [5:0] shift_group;
  logic  [5:0] shift_update;
  grad_t       half;
  grad_t       leaf         [NFILTER][TAPS][2] [NGROUP*GROUP];
  grad_t       group_nxt    [NFILTER][TAPS][2] [           4];
  grad_t       group_r      [NFILTER][TAPS][2] [           4];
  grad_t       grad_nxt     [NFILTER][TAPS][2];
  grad_t       grad_r       [NFILTER][TAPS][2];

  assign shift_group  = 6'(mode_word_r[8].rde ? cfg_r.mu_rde : cfg_r.mu_cma) + 6'(SHIFT_LMS - 1)
                      - 6'(mode_word_r[8].gear);
  assign shift_update = 6'(mode_word_r[10].rde ? cfg_r.mu_rde : cfg_r.mu_cma) + 6'(SHIFT_LMS)
                      - 6'(mode_word_r[10].gear);
  assign half = W_GRAD'(1) <<< shift_group;

  always_comb begin
    for (int f = 0; f < NFILTER; f++) begin
      for (int t = 0; t < TAPS; t++) begin
        for (int r = 0; r < 2; r++) begin
          for (int j = 0; j < NGROUP * GROUP; j++) begin
            leaf[f][t][r][j] = '0;
          end
          for (int g = 0; g < NGRAD; g++) begin
            leaf[f][t][r][g] = W_GRAD'(i_term[g][f/NPOL][f%NPOL][t][r]);
          end
          leaf[f][t][r][NGRAD] = half;
          for (int b = 0; b < 4; b++) begin
            group_nxt[f][t][r][b] = '0;
          end
          for (int b = 0; b < NGROUP; b++) begin
            group_nxt[f][t][r][b] = ((leaf[f][t][r][GROUP*b+0] + leaf[f][t][r][GROUP*b+1])
                                   + (leaf[f][t][r][GROUP*b+2] + leaf[f][t][r][GROUP*b+3]))
                                  + ((leaf[f][t][r][GROUP*b+4] + leaf[f][t][r][GROUP*b+5])
                                   + (leaf[f][t][r][GROUP*b+6] + leaf[f][t][r][GROUP*b+7]));
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_stage[8]) begin
      group_r <= group_nxt;
    end
  end

  always_comb begin
    for (int f = 0; f < NFILTER; f++) begin
      for (int t = 0; t < TAPS; t++) begin
        for (int r = 0; r < 2; r++) begin
          grad_nxt[f][t][r] = (group_r[f][t][r][0] + group_r[f][t][r][1])
                            + (group_r[f][t][r][2] + group_r[f][t][r][3]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_stage[9]) begin
      grad_r <= grad_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Tap update
  // ---------------------------------------------------------------------------
  tap_t                      taps_r             [NFILTER] [TAPS];
  tap_t                      spike              [NFILTER] [TAPS];
  tap_t                      window_taps        [NFILTER] [TAPS];
  tap_t                      updated            [NFILTER] [TAPS];
  tap_t                      orthogonal         [NFILTER] [TAPS];
  tap_t                      chosen             [NFILTER] [TAPS];
  tap_t                      centre             [NFILTER];
  logic signed  [W_FULL-1:0] tap_full           [NFILTER] [TAPS] [2];
  logic signed  [ W_TAP-1:0] leak               [NFILTER] [TAPS] [2];
  tap_operand_t              operands_r         [NFILTER] [TAPS];
  tap_operand_t              updated_operands   [NFILTER] [TAPS];
  tap_operand_t              window_operands    [NFILTER] [TAPS];
  tap_operand_t              spike_operands     [NFILTER] [TAPS];
  tap_operand_t              chosen_operands    [NFILTER] [TAPS];
  tap_operand_t              orthogonal_operands[NFILTER] [TAPS];

  function automatic logic [W_TAP-1:0] negate(input logic [W_TAP-1:0] value);
    logic signed [W_TAP:0] wide;
    wide = -(W_TAP + 1)'($signed(value));
    return (wide > (W_TAP + 1)'((1 << (W_TAP - 1)) - 1)) ? {1'b0, {(W_TAP - 1) {1'b1}}}
                                                          : W_TAP'(wide);
  endfunction

  // Truncation toward zero: floor of the shift plus one for a negative tap
  // with bits shifted out.
  function automatic logic signed [W_TAP-1:0] leak_of(input logic [W_TAP-1:0] value,
                                                      input logic [3:0] shift);
    logic signed [W_TAP-1:0] floor;
    logic        [W_TAP-1:0] lost;
    floor = $signed(value) >>> shift;
    lost  = value & W_TAP'((32'(1) << shift) - 1);
    if (shift == 4'd0) return '0;
    return floor + W_TAP'(value[W_TAP-1] && (lost != '0));
  endfunction

  function automatic logic [W_TAP_OP-1:0] operand_of(input logic signed [W_ROUND-1:0] value);
    logic signed [W_ROUNDED-1:0] rounded;
    rounded = W_ROUNDED'((value + OP_HALF) >>> OP_DROP);
    if (rounded > OP_MAX) return OP_MAX[W_TAP_OP-1:0];
    if (rounded < OP_MIN) return OP_MIN[W_TAP_OP-1:0];
    return rounded[W_TAP_OP-1:0];
  endfunction

  always_comb begin
    for (int f = 0; f < NFILTER; f++) begin
      for (int t = 0; t < TAPS; t++) begin
        spike[f][t]       = '0;
        window_taps[f][t] = i_taps[f][t];
        for (int r = 0; r < 2; r++) begin
          leak[f][t][r] = leak_of(taps_r[f][t][r], cfg_r.leak);
          tap_full[f][t][r] = W_FULL'($signed(taps_r[f][t][r])) - W_FULL'(leak[f][t][r]) -
              W_FULL'(grad_r[f][t][r] >>> shift_update);
          if (tap_full[f][t][r] > TAP_MAX) begin
            updated[f][t][r] = TAP_MAX[W_TAP-1:0];
          end else if (tap_full[f][t][r] < TAP_MIN) begin
            updated[f][t][r] = TAP_MIN[W_TAP-1:0];
          end else begin
            updated[f][t][r] = tap_full[f][t][r][W_TAP-1:0];
          end

          // Round the unclipped sum, which gives the operand of the clipped
          // tap because any clipped tap rounds to the operand limit. The
          // rounder then runs beside the tap saturation and not after it.
          updated_operands[f][t][r] = operand_of(W_ROUND'(tap_full[f][t][r]));
        end
      end
    end
    spike[0][CENTRE][0]         = TAP_ONE;
    spike[NFILTER-1][CENTRE][0] = TAP_ONE;

    for (int f = 0; f < NFILTER; f++) begin
      for (int t = 0; t < TAPS; t++) begin
        chosen[f][t] = '0;
      end
      chosen[f][CENTRE] = centre[f];
    end

    // X row kept, Y row from the time-reversed conjugate orthogonal
    for (int t = 0; t < TAPS; t++) begin
      orthogonal[0][t]    = taps_r[0][t];
      orthogonal[1][t]    = taps_r[1][t];
      orthogonal[2][t][0] = negate(taps_r[1][TAPS-1-t][0]);
      orthogonal[2][t][1] = taps_r[1][TAPS-1-t][1];
      orthogonal[3][t][0] = taps_r[0][TAPS-1-t][0];
      orthogonal[3][t][1] = negate(taps_r[0][TAPS-1-t][1]);
    end
  end

  assign update_fire = live_r[UPD_LAT-1] && !discard && !hold;

  // Every tap source is rounded ahead of the event select, so that the
  // rounders do not wait for the event decode.
  always_comb begin
    for (int f = 0; f < NFILTER; f++) begin
      for (int t = 0; t < TAPS; t++) begin
        for (int r = 0; r < 2; r++) begin
          window_operands[f][t][r]     = operand_of(W_ROUND'($signed(window_taps[f][t][r])));
          spike_operands[f][t][r]      = operand_of(W_ROUND'($signed(spike[f][t][r])));
          chosen_operands[f][t][r]     = operand_of(W_ROUND'($signed(chosen[f][t][r])));
          orthogonal_operands[f][t][r] = operand_of(W_ROUND'($signed(orthogonal[f][t][r])));
        end
      end
    end
  end

  // Taps and filter operands
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taps_r     <= i_cfg.load_taps ? window_taps : spike;
      operands_r <= i_cfg.load_taps ? window_operands : spike_operands;
    end else if (restart) begin
      taps_r     <= load_flag ? window_taps : spike;
      operands_r <= load_flag ? window_operands : spike_operands;
    end else if (load) begin
      if (i_cfg.load_taps) begin
        taps_r     <= window_taps;
        operands_r <= window_operands;
      end
    end else if (start_fire) begin
      taps_r     <= chosen;
      operands_r <= chosen_operands;
    end else if (sing_fire) begin
      taps_r     <= orthogonal;
      operands_r <= orthogonal_operands;
    end else if (update_fire) begin
      taps_r     <= updated;
      operands_r <= updated_operands;
    end
  end

  always_comb begin
    o_taps = '0;
    for (int f = 0; f < NFILTER; f++) begin
      for (int t = 0; t < TAPS; t++) begin
        o_taps[f][t] = taps_r[f][t];
      end
    end
  end

  assign o_operands = operands_r;

  // ---------------------------------------------------------------------------
  // Singularity check
  // ---------------------------------------------------------------------------
  logic singular;
  logic singular_r;

  ib_eq_sing #(
    .TAPS(TAPS)
  ) u_sing (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_start    (check_r[0]),
    .i_taps     (taps_r),
    .i_threshold(cfg_r.sing_thr),
    .o_singular (singular)
  );

  assign sing_fire = check_r[SING_LAT-1] && singular && !restart && !load && !start_fire && !hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      singular_r <= 1'b0;
    end else begin
      singular_r <= sing_fire;
    end
  end

  // ---------------------------------------------------------------------------
  // Polarization start
  // ---------------------------------------------------------------------------
  logic start;
  logic kept;
  logic kept_power;
  logic start_ready;
  logic start_clear;
  logic start_add;

  // The word of UPD_LAT clocks ago is behind every discard of this clock, so
  // it still counts. Only its tap update yields to the event, and the sums
  // that the event clears drop it by the priority of their clear.
  assign start       = restart || lock_loss;
  assign kept        = live_r[UPD_LAT-1];
  assign kept_power  = live_r[UPD_LAT-2] && !discard;
  assign start_clear = restart || (load && i_cfg.load_taps) || start_fire;
  assign start_add   = kept && run_r[UPD_LAT-1] && pending_r;
  assign start_fire  = pending_r && start_ready && !restart && !load;

  always_comb begin
    pending_nxt = pending_r;
    if (restart) begin
      pending_nxt = est_flag && !load_flag;
    end else if ((load && i_cfg.load_taps) || start_fire) begin
      pending_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= i_cfg.est && !i_cfg.load_taps;
    end else begin
      pending_r <= pending_nxt;
    end
  end

  ib_eq_start #(
    .NGRAD    (NGRAD),
    .EST_SHIFT(EST_SHIFT)
  ) u_start (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_load   (i_stage[9:5]),
    .i_on_time(i_on_time),
    .i_clear  (start_clear),
    .i_add    (start_add),
    .o_ready  (start_ready),
    .o_centre (centre)
  );

  // ---------------------------------------------------------------------------
  // Separation level
  // ---------------------------------------------------------------------------
  // The level is held low while a start estimate is pending, because the taps
  // are about to change. The pending flag of the next clock masks it, so the
  // level leaves the separation register.
  logic separated;

  ib_eq_sep #(
    .NGRAD    (NGRAD),
    .AVG_SHIFT(EST_SHIFT)
  ) u_sep (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_load     (i_stage[9:7]),
    .i_power    (i_power),
    .i_clear    (rewrite || lock_loss),
    .i_add      (kept),
    .i_threshold(cfg_r.sep_thr),
    .i_mask     (pending_nxt),
    .o_sep      (separated)
  );

  // ---------------------------------------------------------------------------
  // Powers, step gear and switch
  // ---------------------------------------------------------------------------
  logic [2*W_SYM-1:0]       power_stat [4][NPOL];
  logic                     met;
  logic [   NPOL-1:0][15:0] signal_pow;
  logic [   NPOL-1:0][15:0] error_pow;

  always_comb begin
    for (int g = 0; g < 4; g++) begin
      power_stat[g] = i_power[g];
    end
  end

  ib_eq_mode #(
    .W_ERR (W_ERR),
    .NSTAGE(NSTAGE)
  ) u_mode (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_stage        (i_stage),
    .i_count_input  (run_r[UPD_LAT-2]),
    .i_start        (start),
    .i_kept_power   (kept_power),
    .i_kept         (kept),
    .i_update       (update_fire),
    .i_switch_err   (cfg_r.switch_err),
    .i_switch_words (cfg_r.switch_words),
    .i_radius_middle(cfg_r.rde_r2[1]),
    .i_power        (power_stat),
    .i_rde_error    (i_rde_error),
    .i_in_power     (i_in_power),
    .o_gear         (gear_now),
    .o_rde          (state_rde),
    .o_rde_nxt      (state_rde_nxt),
    .o_met          (met),
    .o_signal_pow   (signal_pow),
    .o_error_pow    (error_pow)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  // The reported mode is registered from the settings and switch state of the
  // next clock, so it leaves a flip-flop and still equals rde_now.
  logic [1:0] mode_sel_nxt;
  logic       rde_sts_nxt;
  logic [1:0] mode_sts_r;

  assign mode_sel_nxt = load ? i_cfg.mode : cfg_r.mode;

  assign rde_sts_nxt  = mode_rde(mode_sel_nxt, state_rde_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_sts_r <= mode_rde(i_cfg.mode, 1'b0) ? MODE_RDE : MODE_CMA;
    end else begin
      mode_sts_r <= rde_sts_nxt ? MODE_RDE : MODE_CMA;
    end
  end

  always_comb begin
    o_sts          = '0;
    o_sts.mode     = mode_sts_r;
    o_sts.singular = singular_r;
    o_sts.cma_met  = met;
    o_sts.sep      = separated;
    o_sts.err_pow  = error_pow;
    o_sts.sig_pow  = signal_pow;
  end

  logic unused_input;
  assign unused_input = ^{i_acq.lock, i_acq.run, i_acq.cfo_run, i_stage[NSTAGE-1], i_stage[4:0]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic        [  UPD_LAT:0]           out_of_reset_r;
  logic                                leak_ok;
  logic                                clip_ok;
  logic                                operand_ok;
  logic signed [ W_TAP_OP:0]           expected_operand;
  tap_t        [NFILTER-1:0][TAPS-1:0] taps_flat;
  logic        [UPD_LAT-1:0]           entered_r;

  always_ff @(posedge i_clk) begin
    out_of_reset_r <= {out_of_reset_r[UPD_LAT-1:0], i_rst_n};
    entered_r      <= {entered_r[UPD_LAT-2:0], i_valid};
  end

  // Operand from the kept bits plus the first dropped bit, with the one
  // value that rounds past the top clipped back
  always_comb begin
    operand_ok       = 1'b1;
    expected_operand = '0;
    for (int f = 0; f < NFILTER; f++) begin
      for (int t = 0; t < TAPS; t++) begin
        for (int r = 0; r < 2; r++) begin
          expected_operand = (W_TAP_OP + 1)'($signed(taps_r[f][t][r][W_TAP-1:OP_DROP])) +
              (W_TAP_OP + 1)'(taps_r[f][t][r][OP_DROP-1]);
          if (expected_operand == (W_TAP_OP + 1)'(1 << (W_TAP_OP - 1))) begin
            expected_operand = expected_operand - 1'b1;
          end
          operand_ok &= (operands_r[f][t][r] == expected_operand[W_TAP_OP-1:0]);
        end
      end
    end
  end

  always_comb begin
    leak_ok = 1'b1;
    clip_ok = 1'b1;
    for (int f = 0; f < NFILTER; f++) begin
      for (int t = 0; t < TAPS; t++) begin
        taps_flat[f][t] = taps_r[f][t];
        for (int r = 0; r < 2; r++) begin
          // Leakage moves a tap toward zero and never across it
          if ($signed(taps_r[f][t][r]) >= 0) begin
            leak_ok &= (leak[f][t][r] >= 0) && (leak[f][t][r] <= $signed(taps_r[f][t][r]));
          end else begin
            leak_ok &= (leak[f][t][r] <= 0) && (leak[f][t][r] >= $signed(taps_r[f][t][r]));
          end
          // Out of range results take the limit on their own side
          if (tap_full[f][t][r] > TAP_MAX) begin
            clip_ok &= (updated[f][t][r] == TAP_MAX[W_TAP-1:0]);
          end else if (tap_full[f][t][r] < TAP_MIN) begin
            clip_ok &= (updated[f][t][r] == TAP_MIN[W_TAP-1:0]);
          end else begin
            clip_ok &= (W_FULL'($signed(updated[f][t][r])) == tap_full[f][t][r]);
          end
        end
      end
    end
  end

  // An update comes from a valid word that entered UPD_LAT clocks before
  a_update_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (&out_of_reset_r) && update_fire |-> entered_r[UPD_LAT-1]);

  // Taps change only by a load, a restart, the chosen start, a recovery or
  // an update
  a_taps_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      load || restart || start_fire || sing_fire || update_fire
  ) |-> $stable(
      taps_flat
  ));

  // Frozen or held taps move only with a load, a restart or the chosen start
  a_taps_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      hold
  ) && !$past(
      load || restart || start_fire
  ) |-> $stable(
      taps_flat
  ));

  // No word updates the taps while a start estimate is pending
  a_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pending_r |-> !update_fire && !sing_fire);

  // The chosen start is written only while an estimate is pending
  a_start_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_fire |-> pending_r && start_ready);

  a_leak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leak_ok);

  a_clip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) update_fire |-> clip_ok);

  a_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sts.mode == MODE_CMA || o_sts.mode == MODE_RDE);

  // Registered status equals the mode in use
  a_mode_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_sts.mode == MODE_RDE) == rde_now);

  a_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(singular_r && $past(singular_r)));

  a_operand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) operand_ok);

  a_known_taps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(taps_flat));

  a_gear_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_word_r[10].gear <= 2'd2);
`endif

endmodule
