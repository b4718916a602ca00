// =============================================================================
// ib_cdest.sv : dispersion coefficient generator
// =============================================================================

module ib_cdest
  import ib_pkg::*;
  import ib_regs_pkg::*;
  import ib_cdest_pkg::*;
  import ib_cdest_table_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  cd_cfg_t               i_cfg,
  input  logic                  i_start,
  input  logic                  i_bank,
  output coef_wr_t [G_COEF-1:0] o_wr,
  output cd_sts_t               o_sts,

  // Scan
  input  logic                            i_dp_rst_n,
  input  logic                            i_scan_start,
  input  logic                            i_swap_pending,
  input  logic                            i_spec_valid,
  input  cd_t         [  NPOL-1:0][N-1:0] i_spec,
  output logic signed [W_DISP-1:0]        o_scan_disp
);

  localparam int QUARTER_N = N / 4;
  localparam int WRITE_STEP = N / G_COEF;
  localparam int FILL_CLOCKS = N / FILL + 3;
  localparam int SEG4_WORDS = N / 4;
  localparam int SEG7_WORDS = N / RMAX;

  // ---------------------------------------------------------------------------
  // Control state
  // ---------------------------------------------------------------------------
  gen_state_e                state_r;
  logic        [W_COUNT-1:0] count_r;
  logic        [W_STAGE-1:0] stage_r;
  logic                      pass_r;
  logic                      bank_r;
  logic                      window_r;
  logic                      clamp_r;
  logic signed [ W_DISP-1:0] disp_used_r;

  gen_state_e                state_nxt;
  logic                      busy_r;
  logic                      swap_r;
  logic                      write_r;
  logic                      clamp_out_r;

  logic                      start_ok;
  logic signed [   W_DISP:0] disp_wide;
  logic signed [ W_DISP-1:0] disp_clamped;
  logic                      disp_over;

  logic                      scan_busy;
  logic                      scan_done;
  logic                      scan_clamp;
  logic                      scan_load;
  logic signed [ W_DISP-1:0] scan_disp;
  logic        [       31:0] scan_tone;

  // The scan enable is read by the register side
  logic                      unused_cfg;

  assign unused_cfg = i_cfg.scan;

  assign start_ok   = (i_start || scan_load) && i_cfg.src_gen && (state_r == GEN_IDLE);
  assign disp_wide  = (W_DISP + 1)'(i_cfg.disp);

  always_comb begin
    disp_over    = 1'b1;
    disp_clamped = W_DISP'(CD_LIMIT_PSNM);
    if (disp_wide < -(W_DISP + 1)'(CD_LIMIT_PSNM)) begin
      disp_clamped = -W_DISP'(CD_LIMIT_PSNM);
    end else if (disp_wide <= (W_DISP + 1)'(CD_LIMIT_PSNM)) begin
      disp_over    = 1'b0;
      disp_clamped = i_cfg.disp;
    end
  end

  // stage shape
  logic stage_dit;
  logic stage_radix7;
  logic stage_last;
  logic stage_final;
  int   stage_dif;
  int   stage_reads;

  always_comb begin
    stage_dit    = (int'(stage_r) >= NSTAGE);
    stage_dif    = stage_dit ? (2 * NSTAGE - 1 - int'(stage_r)) : int'(stage_r);
    stage_radix7 = (N7 == 7) && (stage_dif == NSTAGE - 1);
    stage_last   = (stage_dif == NSTAGE - 1);
    stage_final  = (int'(stage_r) == 2 * NSTAGE - 1);
    stage_reads  = stage_radix7 ? NROW / 7 : NROW / 4;
  end

  logic count_end;

  always_comb begin
    unique case (state_r)
      GEN_FILL:  count_end = (int'(count_r) == FILL_CLOCKS - 1);
      GEN_STAGE: count_end = (int'(count_r) == stage_reads + LAT_BFLY - 1);
      GEN_WRITE: count_end = (int'(count_r) == WRITE_STEP - 1);
      default:   count_end = 1'b1;
    endcase
  end

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      GEN_IDLE:  if (start_ok) state_nxt = GEN_INIT;
      GEN_INIT:  state_nxt = GEN_FILL;
      GEN_FILL:  if (count_end) state_nxt = GEN_STAGE;
      GEN_STAGE: if (count_end && stage_final) state_nxt = GEN_WRITE;
      GEN_WRITE: if (count_end && pass_r) state_nxt = GEN_SWAP;
      default:   state_nxt = GEN_IDLE;
    endcase
  end

  // Status flags decoded from the next state, so that every output of the
  // unit leaves a flip-flop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= 1'b0;
      swap_r      <= 1'b0;
      write_r     <= 1'b0;
      clamp_out_r <= 1'b0;
    end else begin
      busy_r      <= (state_nxt != GEN_IDLE);
      swap_r      <= (state_nxt == GEN_SWAP);
      write_r     <= (state_nxt == GEN_WRITE);
      clamp_out_r <= clamp_r || scan_clamp;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= GEN_IDLE;
      count_r     <= '0;
      stage_r     <= '0;
      pass_r      <= 1'b0;
      bank_r      <= 1'b0;
      window_r    <= 1'b0;
      clamp_r     <= 1'b0;
      disp_used_r <= '0;
    end else begin
      clamp_r <= 1'b0;
      unique case (state_r)
        GEN_IDLE: begin
          if (start_ok) begin
            bank_r      <= i_bank;
            window_r    <= i_cfg.window;
            disp_used_r <= scan_load ? scan_disp : disp_clamped;
            clamp_r     <= !scan_load && disp_over;
          end
        end
        GEN_INIT: begin
          count_r <= '0;
        end
        GEN_FILL: begin
          count_r <= count_r + 1'b1;
          if (count_end) begin
            stage_r <= '0;
            count_r <= '0;
          end
        end
        GEN_STAGE: begin
          count_r <= count_r + 1'b1;
          if (count_end) begin
            count_r <= '0;
            if (stage_final) begin
              pass_r <= 1'b0;
            end else begin
              stage_r <= stage_r + 1'b1;
            end
          end
        end
        GEN_WRITE: begin
          count_r <= count_r + 1'b1;
          if (count_end) begin
            count_r <= '0;
            pass_r  <= 1'b1;
          end
        end
        default: ;
      endcase
      state_r <= state_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Dispersion scan
  // ---------------------------------------------------------------------------
  ib_cdest_scan u_scan (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_dp_rst_n    (i_dp_rst_n),
    .i_cfg         (i_cfg),
    .i_start       (i_scan_start),
    .i_spec_valid  (i_spec_valid),
    .i_spec        (i_spec),
    .i_gen_idle    (state_r == GEN_IDLE),
    .i_gen_start   (i_start),
    .i_swap_pending(i_swap_pending),
    .o_busy        (scan_busy),
    .o_done        (scan_done),
    .o_clamp       (scan_clamp),
    .o_load        (scan_load),
    .o_disp        (scan_disp),
    .o_tone        (scan_tone)
  );

  assign o_scan_disp = scan_disp;

  // ---------------------------------------------------------------------------
  // Phasors
  // ---------------------------------------------------------------------------
  logic           fill_valid;
  gen_row_t [3:0] fill_rows;

  ib_cdest_phasor u_phasor (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_go   (state_r == GEN_INIT),
    .i_disp (disp_used_r),
    .o_valid(fill_valid),
    .o_rows (fill_rows)
  );

  // ---------------------------------------------------------------------------
  // Stores
  // ---------------------------------------------------------------------------
  // Stage k reads store A when k is even; the fill and the final write use A.
  logic reading;
  logic read_a;

  assign reading = (state_r == GEN_STAGE) && (int'(count_r) < stage_reads);
  assign read_a  = !stage_r[0];

  gen_row_t [RMAX-1:0] a_chain;
  gen_row_t [     3:0] a_seg4;
  gen_row_t [RMAX-1:0] a_seg7;
  gen_row_t [RMAX-1:0] b_chain;
  gen_row_t [     3:0] b_seg4;
  gen_row_t [RMAX-1:0] b_seg7;
  gen_row_t [RMAX-1:0] a_in;
  gen_row_t [RMAX-1:0] b_in;
  shift_e              a_shift;
  shift_e              b_shift;

  gen_row_t [RMAX-1:0] read_chain;
  gen_row_t [     3:0] read_seg4;
  gen_row_t [RMAX-1:0] read_seg7;
  gen_row_t [RMAX-1:0] rotate_rows;
  gen_row_t [RMAX-1:0] write_rows;
  logic                bfly_valid;
  shift_e              read_shift;
  shift_e              write_shift;

  assign read_chain = read_a ? a_chain : b_chain;
  assign read_seg4  = read_a ? a_seg4 : b_seg4;
  assign read_seg7  = read_a ? a_seg7 : b_seg7;

  always_comb begin
    if (stage_dit) begin
      read_shift  = stage_radix7 ? SHIFT_CHAIN7 : SHIFT_CHAIN4;
      write_shift = stage_radix7 ? SHIFT_SEG7 : SHIFT_SEG4;
      rotate_rows = read_chain;
    end else begin
      read_shift  = stage_radix7 ? SHIFT_SEG7 : SHIFT_SEG4;
      write_shift = stage_radix7 ? SHIFT_CHAIN7 : SHIFT_CHAIN4;
      rotate_rows = '0;
      for (int j = 0; j < 4; j++) rotate_rows[j] = read_seg4[j];
      if (stage_radix7) rotate_rows = read_seg7;
    end
  end

  always_comb begin
    a_shift = SHIFT_HOLD;
    b_shift = SHIFT_HOLD;
    a_in    = '0;
    b_in    = '0;
    unique case (state_r)
      GEN_FILL: begin
        if (fill_valid) a_shift = SHIFT_CHAIN4;
        for (int j = 0; j < 4; j++) a_in[j] = fill_rows[j];
      end
      GEN_STAGE: begin
        if (read_a) begin
          if (reading) a_shift = read_shift;
          if (bfly_valid) b_shift = write_shift;
          a_in = rotate_rows;
          b_in = write_rows;
        end else begin
          if (reading) b_shift = read_shift;
          if (bfly_valid) a_shift = write_shift;
          b_in = rotate_rows;
          a_in = write_rows;
        end
      end
      GEN_WRITE: begin
        a_shift = SHIFT_OUT;
        a_in    = a_chain;
      end
      default: begin
        a_shift = SHIFT_HOLD;
      end
    endcase
  end

  ib_cdest_store u_store_a (
    .i_clk  (i_clk),
    .i_shift(a_shift),
    .i_rows (a_in),
    .o_chain(a_chain),
    .o_seg4 (a_seg4),
    .o_seg7 (a_seg7)
  );

  ib_cdest_store u_store_b (
    .i_clk  (i_clk),
    .i_shift(b_shift),
    .i_rows (b_in),
    .o_chain(b_chain),
    .o_seg4 (b_seg4),
    .o_seg7 (b_seg7)
  );

  // ---------------------------------------------------------------------------
  // Butterfly inputs
  // ---------------------------------------------------------------------------
  gen_word_t [ROW-1:0][RMAX-1:0] bfly_in;

  always_comb begin
    bfly_in = '0;
    for (int g = 0; g < ROW; g++) begin
      for (int q = 0; q < RMAX; q++) begin
        int flat;
        flat = (stage_radix7 ? 7 : 4) * g + q;
        if (stage_dit) begin
          if (stage_radix7 || q < 4) bfly_in[g][q] = read_chain[flat/ROW][flat%ROW];
        end else if (stage_radix7) begin
          bfly_in[g][q] = read_seg7[q][g];
        end else if (q < 4) begin
          bfly_in[g][q] = read_seg4[q][g];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output factors
  // ---------------------------------------------------------------------------
  // The factor meets its words four clocks after the read, so the read count
  // is delayed by three and the factor registered once.
  localparam int W_READ = $clog2(NROW + 1);

  logic    [    2:0][W_READ-1:0] read_count_r;
  factor_t [ROW-1:0][  RMAX-1:0] factor_r;
  factor_t [ROW-1:0][  RMAX-1:0] factor_nxt;

  always_ff @(posedge i_clk) begin
    read_count_r <= {read_count_r[1:0], W_READ'(count_r)};
  end

  function automatic factor_t twiddle(int e, logic inverse);
    int                         quadrant;
    int                         offset;
    logic signed [W_FACTOR-1:0] near;
    logic signed [W_FACTOR-1:0] far;
    factor_t                    f;
    quadrant = (e < QUARTER_N) ? 0 : (e < 2 * QUARTER_N) ? 1 : (e < 3 * QUARTER_N) ? 2 : 3;
    offset   = e - quadrant * QUARTER_N;

    // Exponents past one turn only occur on lanes whose factor is dropped
    if (offset < 0 || offset > QUARTER_N) offset = 0;
    near = TWIDDLE_COS[TWIDDLE_BASE+offset];
    far  = TWIDDLE_COS[TWIDDLE_BASE+QUARTER_N-offset];
    unique case (quadrant)
      0: begin
        f.re = near;
        f.im = far;
      end
      1: begin
        f.re = -far;
        f.im = near;
      end
      2: begin
        f.re = -near;
        f.im = -far;
      end
      default: begin
        f.re = far;
        f.im = -near;
      end
    endcase
    if (!inverse) f.im = -f.im;
    return f;
  endfunction

  function automatic factor_t window(int t, logic taper);
    localparam int EDGE = N / 16;
    factor_t f;
    int      edge_index;
    f.im       = '0;
    f.re       = W_FACTOR'(1 << Q);
    edge_index = (t < EDGE) ? t : N / 2 - t;
    if (edge_index < 0 || edge_index >= EDGE) edge_index = 0;
    if (t < 0 || t > N / 2) f.re = '0;
    else if (taper && (t < EDGE || N / 2 - t < EDGE)) f.re = RAMP[RAMP_BASE+edge_index];
    return f;
  endfunction

  // Time index at position radix x c + p after the inverse transform
  function automatic int time_of(int c, int p);
    int digits;
    int reversed;
    digits   = (N7 == 7) ? M : M - 1;
    reversed = 0;
    for (int d = 0; d < digits; d++)
    reversed = reversed | (((c >> (2 * d)) & 3) << (2 * (digits - 1 - d)));
    return reversed + (p << (2 * digits));
  endfunction

  always_comb begin
    int t;
    t          = int'(read_count_r[2]);
    factor_nxt = '0;
    for (int g = 0; g < ROW; g++) begin
      for (int p = 0; p < RMAX; p++) begin
        int c;
        int span;
        int radix;
        int pos;
        int time_index;
        c          = ROW * t + g;
        radix      = stage_radix7 ? 7 : 4;
        span       = 1;
        pos        = 0;
        time_index = 0;
        if (!stage_dit && stage_last) begin
          time_index       = time_of(c, p);
          factor_nxt[g][p] = window(time_index, window_r);
        end else if (!stage_dit) begin
          span             = 1 << (2 * stage_dif);
          factor_nxt[g][p] = twiddle((c & ~(span - 1)) * p, 1'b1);
        end else if (stage_final) begin
          factor_nxt[g][p].re = W_FACTOR'(OUT_GAIN);
          factor_nxt[g][p].im = '0;
        end else begin
          span             = 1 << (2 * (stage_dif - 1));
          pos              = c + p * (stage_radix7 ? SEG7_WORDS : SEG4_WORDS);
          factor_nxt[g][p] = twiddle(((pos >> 2) & ~(span - 1)) * (pos & 3), 1'b0);
        end
        if (p >= radix) factor_nxt[g][p] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    factor_r <= factor_nxt;
  end

  // ---------------------------------------------------------------------------
  // Butterflies
  // ---------------------------------------------------------------------------
  gen_word_t [ROW-1:0][RMAX-1:0] bfly_out;

  ib_cdest_bfly u_bfly (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_radix7 (stage_radix7),
    .i_inverse(!stage_dit),
    .i_last   (stage_final),
    .i_drop   (stage_dit ? 2'd0 : (stage_radix7 ? 2'd3 : 2'd2)),
    .i_valid  (reading),
    .i_words  (bfly_in),
    .i_factor (factor_r),
    .o_valid  (bfly_valid),
    .o_words  (bfly_out)
  );

  // write rows in the order of the write shift
  always_comb begin
    write_rows = '0;
    for (int g = 0; g < ROW; g++) begin
      for (int p = 0; p < RMAX; p++) begin
        int flat;
        flat = (stage_radix7 ? 7 : 4) * g + p;
        if (stage_dit) begin
          if (stage_radix7 || p < 4) write_rows[p][g] = bfly_out[g][p];
        end else if (stage_radix7 || p < 4) begin
          write_rows[flat/ROW][flat%ROW] = bfly_out[g][p];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank writes and status
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < G_COEF; i++) begin
      o_wr[i].valid = write_r;
      o_wr[i].bank  = !bank_r;
      o_wr[i].pol   = pass_r;
      o_wr[i].index = LOG2N'(G_COEF * int'(count_r) + i);
      o_wr[i].re    = a_chain[i/ROW][i%ROW].re[WF-1:0];
      o_wr[i].im    = a_chain[i/ROW][i%ROW].im[WF-1:0];
    end
  end

  always_comb begin
    o_sts           = '0;
    o_sts.gen_busy  = busy_r;
    o_sts.gen_done  = swap_r;
    o_sts.swap_req  = swap_r;
    o_sts.clamp     = clamp_out_r;
    o_sts.disp_used = disp_used_r;
    o_sts.scan_busy = scan_busy;
    o_sts.scan_done = scan_done;
    o_sts.tone      = scan_tone;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (table_ok(N))
    else $fatal(1, "no generator tables for N = %0d", N);
    assert (N % G_COEF == 0 && N % (2 * FILL) == 0)
    else $fatal(1, "bank writes %0d or fill lanes %0d do not divide N", G_COEF, FILL);
  end

  a_write_only_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr[0].valid |-> o_sts.gen_busy);

  a_write_inactive_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr[0].valid |-> (o_wr[0].bank == !i_bank));

  a_bank_fixed_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_sts.gen_busy && $past(
      o_sts.gen_busy
  )) |-> $stable(
      i_bank
  ));

  a_swap_after_last_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sts.swap_req |-> ($past(
      o_wr[0].valid
  ) && !o_wr[0].valid));

  a_done_with_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sts.gen_done == o_sts.swap_req);

  a_swap_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sts.swap_req |=> !o_sts.swap_req && !o_sts.gen_busy);

  a_busy_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_ok |=> o_sts.gen_busy);

  a_clamp_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clamp_r |-> $past(start_ok));

  a_scan_load_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scan_load |-> start_ok && !i_start);

  a_src_held_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sts.gen_busy |-> i_cfg.src_gen);
`endif

endmodule
