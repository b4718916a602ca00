// =============================================================================
// ib_cdest_scan.sv : dispersion scan on the clock tone
// =============================================================================

module ib_cdest_scan
  import ib_pkg::*;
  import ib_regs_pkg::*;
  import ib_cdest_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_dp_rst_n,
  input  cd_cfg_t                         i_cfg,
  input  logic                            i_start,
  input  logic                            i_spec_valid,
  input  cd_t         [  NPOL-1:0][N-1:0] i_spec,
  input  logic                            i_gen_idle,
  input  logic                            i_gen_start,
  input  logic                            i_swap_pending,
  output logic                            o_busy,
  output logic                            o_done,
  output logic                            o_clamp,
  output logic                            o_load,
  output logic signed [W_DISP-1:0]        o_disp,
  output logic        [      31:0]        o_tone
);

  localparam int LAST_CHUNK = SCAN_CHUNKS - 1;
  localparam int W_TIMER = $clog2(SCAN_DRAIN + 1);

  typedef struct packed {
    cd_t high;
    cd_t low;
  } scan_pair_t;

  typedef scan_pair_t [NPOL-1:0][SCAN_BINS-1:0] scan_row_t;

  typedef logic signed [W_SCAN_EXACT-1:0] exact_t;

  // Datapath reset ends a scan at once; the chip reset also clears results
  logic run_rst_n;

  assign run_rst_n = i_rst_n && i_dp_rst_n;

  // The generator reads the dispersion and window, the register side the enable
  logic unused_cfg;

  assign unused_cfg = ^{i_cfg.window, i_cfg.scan, i_cfg.disp};

  // ---------------------------------------------------------------------------
  // Control state
  // ---------------------------------------------------------------------------
  scan_state_e                    state_r;
  logic        [     W_TIMER-1:0] timer_r;
  logic        [            15:0] step_r;
  logic        [W_SCAN_COUNT-1:0] count_r;
  logic        [             7:0] blocks_r;
  logic signed [      W_CAND-1:0] group_base_r;
  logic        [W_SCAN_COUNT-1:0] group_first_r;
  logic        [             7:0] taken_r;
  logic                           streaming_r;
  logic        [W_SCAN_CHUNK-1:0] chunk_r;
  logic                           block_first_r;
  logic                           block_last_r;

  logic                           start_ok;
  logic                           all_taken;
  logic                           chunk_end;
  logic                           take;
  logic                           more_groups;
  logic                           finish;

  assign start_ok = i_start && run_rst_n && (state_r == SCAN_IDLE);
  assign all_taken = (taken_r == blocks_r);
  assign chunk_end = streaming_r && (int'(chunk_r) == LAST_CHUNK);
  assign take = (state_r == SCAN_RUN) && !all_taken && i_spec_valid && (!streaming_r || chunk_end);
  assign more_groups = (int'(group_first_r) + SCAN_LANES < int'(count_r));
  assign finish      = (state_r == SCAN_LOAD) && (!i_cfg.src_gen || (i_gen_idle && !i_swap_pending && !i_gen_start));

  always_ff @(posedge i_clk) begin
    if (!run_rst_n) begin
      state_r       <= SCAN_IDLE;
      timer_r       <= '0;
      step_r        <= '0;
      count_r       <= '0;
      blocks_r      <= '0;
      group_base_r  <= '0;
      group_first_r <= '0;
      taken_r       <= '0;
      streaming_r   <= 1'b0;
      chunk_r       <= '0;
      block_first_r <= 1'b0;
      block_last_r  <= 1'b0;
    end else begin
      // chunk reads and block takes
      if (streaming_r) begin
        chunk_r <= chunk_r + 1'b1;
        if (chunk_end) streaming_r <= 1'b0;
      end
      if (take) begin
        streaming_r   <= 1'b1;
        chunk_r       <= '0;
        taken_r       <= taken_r + 1'b1;
        block_first_r <= (taken_r == 8'd0);
        block_last_r  <= (taken_r == blocks_r - 8'd1);
      end

      unique case (state_r)
        SCAN_IDLE: begin
          if (start_ok) begin
            state_r <= SCAN_SET;
            timer_r <= '0;
            step_r <= i_cfg.scan_step;
            count_r       <= (i_cfg.scan_count == 8'd0) ? W_SCAN_COUNT'(1) : W_SCAN_COUNT'(i_cfg.scan_count);
            blocks_r <= (i_cfg.scan_blocks == 8'd0) ? 8'd1 : i_cfg.scan_blocks;
            group_base_r <= W_CAND'(i_cfg.scan_base);
            group_first_r <= '0;
            taken_r <= '0;
          end
        end
        SCAN_SET: begin
          timer_r <= timer_r + 1'b1;
          if (int'(timer_r) == SCAN_SETUP - 1) begin
            state_r <= SCAN_RUN;
            timer_r <= '0;
          end
        end
        SCAN_RUN: begin
          if (all_taken && chunk_end) begin
            state_r <= SCAN_FLUSH;
            timer_r <= '0;
          end
        end
        SCAN_FLUSH: begin
          timer_r <= timer_r + 1'b1;
          if (int'(timer_r) == SCAN_DRAIN - 1) begin
            timer_r <= '0;
            if (more_groups) begin
              state_r       <= SCAN_SET;
              group_base_r  <= group_base_r + W_CAND'(step_r) * W_CAND'(SCAN_LANES);
              group_first_r <= group_first_r + W_SCAN_COUNT'(SCAN_LANES);
              taken_r       <= '0;
            end else begin
              state_r <= SCAN_LOAD;
            end
          end
        end
        SCAN_LOAD: begin
          if (finish) state_r <= SCAN_IDLE;
        end
        default: begin
          state_r <= SCAN_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Window capture
  // ---------------------------------------------------------------------------
  scan_row_t [SCAN_CHUNKS-1:0] rows_r;
  scan_row_t [SCAN_CHUNKS-1:0] rows_new;

  always_comb begin
    for (int c = 0; c < SCAN_CHUNKS; c++) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        for (int h = 0; h < SCAN_BINS; h++) begin
          rows_new[c][pol][h].low  = i_spec[pol][SCAN_FIRST+SCAN_BINS*c+h];
          rows_new[c][pol][h].high = i_spec[pol][SCAN_FIRST+SCAN_OFFSET+SCAN_BINS*c+h];
        end
      end
    end
  end

  // Data only, no reset: a row is read only after a take has written it
  always_ff @(posedge i_clk) begin
    if (take) begin
      rows_r <= rows_new;
    end else if (streaming_r) begin
      for (int c = 0; c < SCAN_CHUNKS - 1; c++) rows_r[c] <= rows_r[c+1];
    end
  end

  // ---------------------------------------------------------------------------
  // Tone products
  // ---------------------------------------------------------------------------
  scan_flags_t       read_flags;
  scan_flags_t [2:0] flags_r;

  always_comb begin
    read_flags             = '0;
    read_flags.valid       = streaming_r;
    read_flags.chunk_first = streaming_r && (chunk_r == '0);
    read_flags.chunk_last  = chunk_end;
    read_flags.block_first = block_first_r;
    read_flags.block_last  = block_last_r;
  end

  always_ff @(posedge i_clk) begin
    if (!run_rst_n) begin
      flags_r <= '0;
    end else begin
      flags_r <= {flags_r[1:0], read_flags};
    end
  end

  // cross products, per polarization
  exact_t [NPOL-1:0][SCAN_BINS-1:0] rr_r;
  exact_t [NPOL-1:0][SCAN_BINS-1:0] ii_r;
  exact_t [NPOL-1:0][SCAN_BINS-1:0] ir_r;
  exact_t [NPOL-1:0][SCAN_BINS-1:0] ri_r;

  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int h = 0; h < SCAN_BINS; h++) begin
        scan_pair_t pair;
        pair = rows_r[0][pol][h];
        rr_r[pol][h] <= exact_t'(pair.low.re) * exact_t'(pair.high.re);
        ii_r[pol][h] <= exact_t'(pair.low.im) * exact_t'(pair.high.im);
        ir_r[pol][h] <= exact_t'(pair.low.im) * exact_t'(pair.high.re);
        ri_r[pol][h] <= exact_t'(pair.low.re) * exact_t'(pair.high.im);
      end
    end
  end

  // polarization sum, X(k) conj X(k + N/8)
  exact_t [SCAN_BINS-1:0] sum_re_r;
  exact_t [SCAN_BINS-1:0] sum_im_r;

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < SCAN_BINS; h++) begin
      sum_re_r[h] <= rr_r[0][h] + ii_r[0][h] + rr_r[1][h] + ii_r[1][h];
      sum_im_r[h] <= ir_r[0][h] - ri_r[0][h] + ir_r[1][h] - ri_r[1][h];
    end
  end

  // round to the product width, which the sum cannot exceed
  scan_prod_t [SCAN_BINS-1:0] prod_r;

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < SCAN_BINS; h++) begin
      prod_r[h].re <= W_SCAN_PROD'((sum_re_r[h] + exact_t'(1 << (SCAN_PROD_SHIFT - 1))) >>> SCAN_PROD_SHIFT);
      prod_r[h].im <= W_SCAN_PROD'((sum_im_r[h] + exact_t'(1 << (SCAN_PROD_SHIFT - 1))) >>> SCAN_PROD_SHIFT);
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate lanes
  // ---------------------------------------------------------------------------
  logic        [SCAN_LANES-1:0]              lane_valid;
  logic        [SCAN_LANES-1:0][W_SCORE-1:0] lane_score;
  logic signed [SCAN_LANES-1:0][ W_DISP-1:0] lane_disp;
  logic        [SCAN_LANES-1:0]              lane_over;

  for (genvar g = 0; g < SCAN_LANES; g++) begin : g_lane
    ib_cdest_scan_lane #(
      .LANE(g)
    ) u_lane (
      .i_clk        (i_clk),
      .i_rst_n      (run_rst_n),
      .i_group_base (group_base_r),
      .i_step       (step_r),
      .i_read       (read_flags),
      .i_prod_flags (flags_r[2]),
      .i_prod       (prod_r),
      .o_score_valid(lane_valid[g]),
      .o_score      (lane_score[g]),
      .o_disp       (lane_disp[g]),
      .o_over       (lane_over[g])
    );
  end

  // ---------------------------------------------------------------------------
  // Winner
  // ---------------------------------------------------------------------------
  // Ties go to the lower lane, and a later group must be strictly stronger
  localparam int LEVELS = $clog2(SCAN_LANES);

  typedef struct packed {
    logic                     active;
    logic [W_SCORE-1:0]       score;
    logic signed [W_DISP-1:0] disp;
    logic                     over;
  } entry_t;

  function automatic entry_t stronger(entry_t a, entry_t b);
    if (b.active && (!a.active || b.score > a.score)) return b;
    return a;
  endfunction

  entry_t [      LEVELS:1][SCAN_LANES/2-1:0] tree_r;
  logic   [      LEVELS:1]                   tree_valid_r;
  entry_t [SCAN_LANES-1:0]                   leaves;

  always_comb begin
    for (int g = 0; g < SCAN_LANES; g++) begin
      leaves[g].active = (int'(group_first_r) + g < int'(count_r));
      leaves[g].score  = lane_score[g];
      leaves[g].disp   = lane_disp[g];
      leaves[g].over   = lane_over[g];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!run_rst_n) begin
      tree_valid_r <= '0;
    end else begin
      tree_valid_r <= {tree_valid_r[LEVELS-1:1], lane_valid[0]};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SCAN_LANES / 2; i++) tree_r[1][i] <= stronger(leaves[2*i], leaves[2*i+1]);
    for (int l = 2; l <= LEVELS; l++) begin
      tree_r[l] <= '0;
      for (int i = 0; i < (SCAN_LANES >> l); i++)
      tree_r[l][i] <= stronger(tree_r[l-1][2*i], tree_r[l-1][2*i+1]);
    end
  end

  entry_t best_r;

  always_ff @(posedge i_clk) begin
    if (!run_rst_n) begin
      best_r <= '0;
    end else if (start_ok) begin
      best_r <= '0;
    end else if (tree_valid_r[LEVELS]) begin
      best_r <= stronger(best_r, tree_r[LEVELS][0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  logic                     result_now;
  logic signed [W_DISP-1:0] disp_r;
  logic        [      31:0] tone_r;
  logic                     clamp_r;

  assign result_now = (state_r == SCAN_FLUSH) && (int'(timer_r) == SCAN_DRAIN - 1) && !more_groups;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disp_r  <= '0;
      tone_r  <= '0;
      clamp_r <= 1'b0;
    end else begin
      clamp_r <= 1'b0;
      if (i_dp_rst_n && result_now) begin
        disp_r  <= best_r.disp;
        tone_r  <= best_r.score[W_SCORE-1-:32];
        clamp_r <= best_r.over;
      end
    end
  end

  // Busy and done leave flip-flops, done one clock after the finish
  logic busy_r;
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!run_rst_n) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      done_r <= finish;
      if (start_ok) busy_r <= 1'b1;
      else if (finish) busy_r <= 1'b0;
    end
  end

  assign o_busy  = busy_r;
  assign o_done  = done_r;
  assign o_load  = finish && i_cfg.src_gen;
  assign o_clamp = clamp_r;
  assign o_disp  = disp_r;
  assign o_tone  = tone_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SCAN_WINDOW % SCAN_BINS == 0 && SCAN_FIRST + SCAN_OFFSET + SCAN_WINDOW <= N)
    else $fatal(1, "scan window of %0d bins does not split into chunks", SCAN_WINDOW);
    assert (W_SCAN_EXACT - SCAN_PROD_SHIFT <= W_SCAN_PROD)
    else $fatal(1, "tone products do not fit %0d bits", W_SCAN_PROD);
    assert (SCAN_DRAIN >= 11 + LEVELS + 1 && SCAN_LANES >= 4)
    else $fatal(1, "drain of %0d clocks is shorter than the score pipeline", SCAN_DRAIN);
  end

  a_take_when_free :
  assert property (@(posedge i_clk) disable iff (!run_rst_n) take |-> !streaming_r || chunk_end);

  a_blocks_bounded :
  assert property (@(posedge i_clk) disable iff (!run_rst_n) taken_r <= blocks_r);

  a_score_in_flush :
  assert property (@(posedge i_clk) disable iff (!run_rst_n) lane_valid[0] |-> state_r == SCAN_FLUSH);

  a_lanes_lockstep :
  assert property (@(posedge i_clk) disable iff (!run_rst_n) lane_valid == '0 || lane_valid == '1);

  a_winner_before_result :
  assert property (@(posedge i_clk) disable iff (!run_rst_n) result_now |-> tree_valid_r == '0);

  a_load_when_owner :
  assert property (@(posedge i_clk) disable iff (!run_rst_n) o_load |-> i_gen_idle && !i_swap_pending && !i_gen_start);

  a_done_single :
  assert property (@(posedge i_clk) disable iff (!run_rst_n) o_done |-> !o_busy ##1 !o_done);
`endif

endmodule
