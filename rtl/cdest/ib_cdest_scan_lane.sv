// =============================================================================
// ib_cdest_scan_lane.sv : score of one scan candidate
// =============================================================================

module ib_cdest_scan_lane
  import ib_pkg::*;
  import ib_cdest_pkg::*;
  import ib_cdest_table_pkg::*;
#(
  parameter int LANE = 0
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  logic signed [   W_CAND-1:0] i_group_base,
  input  logic        [         15:0] i_step,
  input  scan_flags_t                 i_read,
  input  scan_flags_t                 i_prod_flags,
  input  scan_prod_t  [SCAN_BINS-1:0] i_prod,
  output logic                        o_score_valid,
  output logic        [  W_SCORE-1:0] o_score,
  output logic signed [   W_DISP-1:0] o_disp,
  output logic                        o_over
);

  localparam int SLOPE = PHASE_STEP * 7 * N / 4;
  localparam int W_SLOPE = $clog2(SLOPE) + 2;
  localparam int W_RAMP = W_SLOPE + W_DISP;
  localparam int SLOPE_SPLIT = 14;
  localparam int SLOPE_LOW = SLOPE % (1 << SLOPE_SPLIT);
  localparam int SLOPE_HIGH = SLOPE >> SLOPE_SPLIT;
  localparam int QUARTER = 1 << (W_SCAN_INDEX - 2);
  localparam int LOG2_BINS = $clog2(SCAN_BINS);

  typedef logic [W_SCAN_TURN-1:0] turn_t;
  typedef logic signed [W_SCAN_PHASOR-1:0] phasor_part_t;
  typedef logic signed [W_SCAN_TERM-1:0] term_t;
  typedef logic signed [W_SCAN_CORR-1:0] corr_t;
  typedef logic signed [W_SCAN_ROUND-1:0] round_t;

  typedef struct packed {
    phasor_part_t im;
    phasor_part_t re;
  } phasor_t;

  // ---------------------------------------------------------------------------
  // Candidate and ramp step
  // ---------------------------------------------------------------------------
  logic        [   W_CAND-1:0] lane_step_r;
  logic signed [   W_CAND-1:0] raw_r;
  logic signed [   W_DISP-1:0] disp_r;
  logic                        over_r;
  turn_t                       sigma_r;
  turn_t                       chunk_step_r;
  turn_t       [SCAN_BINS-1:0] offset_r;
  logic signed [   W_RAMP-1:0] ramp_low_r;
  logic signed [   W_RAMP-1:0] ramp_high_r;
  logic signed [   W_RAMP-1:0] ramp_product;

  assign ramp_product = (ramp_high_r <<< SLOPE_SPLIT) + ramp_low_r;

  // Block flags of the read are used after the products
  logic unused_read;

  assign unused_read = ^{i_read.block_first, i_read.block_last};

  always_ff @(posedge i_clk) begin
    lane_step_r <= W_CAND'(i_step) * W_CAND'(LANE);
    raw_r       <= i_group_base + $signed(lane_step_r);

    over_r      <= 1'b1;
    if (raw_r > W_CAND'(CD_LIMIT_PSNM)) begin
      disp_r <= W_DISP'(CD_LIMIT_PSNM);
    end else if (raw_r < -W_CAND'(CD_LIMIT_PSNM)) begin
      disp_r <= -W_DISP'(CD_LIMIT_PSNM);
    end else begin
      disp_r <= W_DISP'(raw_r);
      over_r <= 1'b0;
    end

    // The slope product is split in two to keep each stage to one multiplier
    ramp_low_r   <= W_RAMP'(disp_r) * W_RAMP'(SLOPE_LOW);
    ramp_high_r  <= W_RAMP'(disp_r) * W_RAMP'(SLOPE_HIGH);
    sigma_r      <= W_SCAN_TURN'(ramp_product >>> 12);

    chunk_step_r <= sigma_r << LOG2_BINS;
    for (int h = 0; h < SCAN_BINS; h++) offset_r[h] <= turn_t'(sigma_r * h);
  end

  // ---------------------------------------------------------------------------
  // Ramp phase per bin
  // ---------------------------------------------------------------------------
  turn_t                                     chunk_base_r;
  logic    [SCAN_BINS-1:0][W_SCAN_INDEX-1:0] index_r;
  phasor_t [SCAN_BINS-1:0]                   phasor_r;
  phasor_t [SCAN_BINS-1:0]                   phasor_d1_r;
  phasor_t [SCAN_BINS-1:0]                   phasor_nxt;
  turn_t                                     chunk_base;

  assign chunk_base = i_read.chunk_first ? '0 : chunk_base_r;

  always_ff @(posedge i_clk) begin
    if (i_read.valid) chunk_base_r <= chunk_base + chunk_step_r;
  end

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < SCAN_BINS; h++) begin
      turn_t theta;
      theta = chunk_base + offset_r[h] + turn_t'(1 << (W_SCAN_TURN - W_SCAN_INDEX - 1));
      index_r[h] <= W_SCAN_INDEX'(theta >> (W_SCAN_TURN - W_SCAN_INDEX));
    end
  end

  // quarter-wave lookup
  always_comb begin
    for (int h = 0; h < SCAN_BINS; h++) begin
      logic         [             1:0] quadrant;
      logic         [W_SCAN_INDEX-3:0] offset;
      phasor_part_t                    near;
      phasor_part_t                    far;
      quadrant = index_r[h][W_SCAN_INDEX-1-:2];
      offset   = index_r[h][W_SCAN_INDEX-3:0];
      near     = W_SCAN_PHASOR'(SCAN_COS[int'(offset)]);
      far      = W_SCAN_PHASOR'(SCAN_COS[QUARTER-int'(offset)]);
      unique case (quadrant)
        2'd0: begin
          phasor_nxt[h].re = near;
          phasor_nxt[h].im = far;
        end
        2'd1: begin
          phasor_nxt[h].re = -far;
          phasor_nxt[h].im = near;
        end
        2'd2: begin
          phasor_nxt[h].re = -near;
          phasor_nxt[h].im = -far;
        end
        default: begin
          phasor_nxt[h].re = far;
          phasor_nxt[h].im = -near;
        end
      endcase
    end
  end

  // The products arrive three clocks after the read, so the phasor waits one
  always_ff @(posedge i_clk) begin
    phasor_r    <= phasor_nxt;
    phasor_d1_r <= phasor_r;
  end

  // ---------------------------------------------------------------------------
  // Correlation
  // ---------------------------------------------------------------------------
  scan_flags_t [6:0] flags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flags_r <= '0;
    end else begin
      flags_r <= {flags_r[5:0], i_prod_flags};
    end
  end

  // products with the ramp
  term_t [SCAN_BINS-1:0] rr_r;
  term_t [SCAN_BINS-1:0] ii_r;
  term_t [SCAN_BINS-1:0] ri_r;
  term_t [SCAN_BINS-1:0] ir_r;

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < SCAN_BINS; h++) begin
      rr_r[h] <= term_t'(i_prod[h].re) * term_t'(phasor_d1_r[h].re);
      ii_r[h] <= term_t'(i_prod[h].im) * term_t'(phasor_d1_r[h].im);
      ri_r[h] <= term_t'(i_prod[h].re) * term_t'(phasor_d1_r[h].im);
      ir_r[h] <= term_t'(i_prod[h].im) * term_t'(phasor_d1_r[h].re);
    end
  end

  // complex terms and first pair sums
  localparam int PAIRS = SCAN_BINS / 2;

  corr_t [PAIRS-1:0] pair_re_r;
  corr_t [PAIRS-1:0] pair_im_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PAIRS; i++) begin
      pair_re_r[i] <= corr_t'(rr_r[2*i]) - corr_t'(ii_r[2*i]) + corr_t'(rr_r[2*i+1]) - corr_t'(ii_r[2*i+1]);
      pair_im_r[i] <= corr_t'(ri_r[2*i]) + corr_t'(ir_r[2*i]) + corr_t'(ri_r[2*i+1]) + corr_t'(ir_r[2*i+1]);
    end
  end

  // chunk sum
  corr_t chunk_re_r;
  corr_t chunk_im_r;

  always_ff @(posedge i_clk) begin
    corr_t sum_re;
    corr_t sum_im;
    sum_re = '0;
    sum_im = '0;
    for (int i = 0; i < PAIRS; i++) begin
      sum_re = sum_re + pair_re_r[i];
      sum_im = sum_im + pair_im_r[i];
    end
    chunk_re_r <= sum_re;
    chunk_im_r <= sum_im;
  end

  // block sum over the chunks
  corr_t corr_re_r;
  corr_t corr_im_r;

  always_ff @(posedge i_clk) begin
    if (flags_r[2].valid) begin
      corr_re_r <= flags_r[2].chunk_first ? chunk_re_r : corr_re_r + chunk_re_r;
      corr_im_r <= flags_r[2].chunk_first ? chunk_im_r : corr_im_r + chunk_im_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Squared magnitude and score
  // ---------------------------------------------------------------------------
  typedef logic signed [2*W_SCAN_ROUND-1:0] square_t;

  corr_t                 shifted_re;
  corr_t                 shifted_im;
  round_t                round_re_r;
  round_t                round_im_r;
  square_t               square_re_r;
  square_t               square_im_r;
  logic    [W_SCORE-1:0] energy_r;
  logic    [W_SCORE-1:0] score_r;
  logic    [  W_SCORE:0] score_sum;

  assign shifted_re = (corr_re_r + corr_t'(1 << (SCAN_CORR_SHIFT - 1))) >>> SCAN_CORR_SHIFT;
  assign shifted_im = (corr_im_r + corr_t'(1 << (SCAN_CORR_SHIFT - 1))) >>> SCAN_CORR_SHIFT;

  always_ff @(posedge i_clk) begin
    round_re_r  <= W_SCAN_ROUND'(shifted_re);
    round_im_r  <= W_SCAN_ROUND'(shifted_im);
    square_re_r <= square_t'(round_re_r) * square_t'(round_re_r);
    square_im_r <= square_t'(round_im_r) * square_t'(round_im_r);
    energy_r    <= W_SCORE'(square_re_r) + W_SCORE'(square_im_r);
  end

  assign score_sum = (W_SCORE + 1)'(score_r) + (W_SCORE + 1)'(energy_r);

  // The score saturates at its top code; a new group restarts it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      score_r <= '0;
    end else if (flags_r[6].valid && flags_r[6].chunk_last) begin
      if (flags_r[6].block_first) score_r <= energy_r;
      else if (score_sum[W_SCORE]) score_r <= '1;
      else score_r <= score_sum[W_SCORE-1:0];
    end
  end

  logic score_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      score_valid_r <= 1'b0;
    end else begin
      score_valid_r <= flags_r[6].valid && flags_r[6].chunk_last && flags_r[6].block_last;
    end
  end

  assign o_score_valid = score_valid_r;
  assign o_score       = score_r;
  assign o_disp        = disp_r;
  assign o_over        = over_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SCAN_BINS == 8)
    else $fatal(1, "the chunk sum is written for eight bins, not %0d", SCAN_BINS);
  end

  // Sums below 2^29 round into twenty bits, so the squares need no clip
  a_round_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flags_r[3].valid && flags_r[3].chunk_last |->
      ((shifted_re >>> (W_SCAN_ROUND - 1)) == 0 || (shifted_re >>> (W_SCAN_ROUND - 1)) == -1) &&
      ((shifted_im >>> (W_SCAN_ROUND - 1)) == 0 || (shifted_im >>> (W_SCAN_ROUND - 1)) == -1));

  a_last_chunk_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read.chunk_last |-> i_read.valid);
`endif

endmodule
