// =============================================================================
// ib_cfo_est.sv : fourth-power frequency estimator
// =============================================================================

module ib_cfo_est
  import ib_pkg::*;
  import ib_cfo_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Registered input word and its interval tags
  input logic                    i_load,
  input logic                    i_first,
  input logic                    i_last,
  input csym_t [NPOL-1:0][S-1:0] i_data,

  output logic                           o_est_valid,
  output logic        [  NPOL-1:0][31:0] o_est,
  output logic signed [W_FREQ-1:0]       o_est_combined
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int DEPTH = 11;  // input register to vector register
  localparam int ACC = 9;  // stage of the accumulation
  localparam int NVEC = NPOL + 1;

  localparam int EST_SHIFT = W_FREQ - W_ANGLE - 2;

  typedef logic signed [W_ACC-1:0] acc_part_t;
  typedef logic signed [W_ACC:0] acc_wide_t;
  typedef logic signed [W_WORD_SUM-1:0] word_sum_t;

  localparam acc_part_t ACC_MAX = {1'b0, {(W_ACC - 1) {1'b1}}};
  localparam acc_part_t ACC_MIN = {1'b1, {(W_ACC - 1) {1'b0}}};

  if (2 * CFO_PAIRS != S) begin : g_pair_check
    $error("the estimator needs an even number of symbols per word");
  end

  // ---------------------------------------------------------------------------
  // Stage valids and tags
  // ---------------------------------------------------------------------------
  logic [DEPTH:0] load;
  logic [DEPTH:0] first;
  logic [DEPTH:0] last;

  ib_stage_tag #(
    .DEPTH(DEPTH)
  ) u_stage_tag (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_load (i_load),
    .i_first(i_first),
    .i_last (i_last),
    .o_load (load),
    .o_first(first),
    .o_last (last)
  );

  // ---------------------------------------------------------------------------
  // Pair lanes
  // ---------------------------------------------------------------------------
  fourth_t [NPOL-1:0][CFO_PAIRS-1:0] fourth;

  for (genvar j = 0; j < CFO_PAIRS; j++) begin : g_lane
    csym_t   [NPOL-1:0] late;
    csym_t   [NPOL-1:0] early;
    fourth_t [NPOL-1:0] lane_fourth;

    for (genvar p = 0; p < NPOL; p++) begin : g_pol
      assign late[p]      = i_data[p][2*j+1];
      assign early[p]     = i_data[p][2*j];
      assign fourth[p][j] = lane_fourth[p];
    end

    ib_cfo_est_lane u_lane (
      .i_clk              (i_clk),
      .i_load_product     (load[0]),
      .i_load_clip_product(load[1]),
      .i_load_square      (load[2]),
      .i_load_clip_square (load[3]),
      .i_load_fourth      (load[4]),
      .i_load_result      (load[5]),
      .i_late             (late),
      .i_early            (early),
      .o_fourth           (lane_fourth)
    );
  end

  // ---------------------------------------------------------------------------
  // Word sums
  // ---------------------------------------------------------------------------
  word_sum_t [NPOL-1:0] word_re;
  word_sum_t [NPOL-1:0] word_im;

  for (genvar p = 0; p < NPOL; p++) begin : g_tree
    logic [CFO_PAIRS-1:0][W_Q-1:0] part_re;
    logic [CFO_PAIRS-1:0][W_Q-1:0] part_im;

    for (genvar j = 0; j < CFO_PAIRS; j++) begin : g_part
      assign part_re[j] = fourth[p][j].re;
      assign part_im[j] = fourth[p][j].im;
    end

    ib_sum_tree #(
      .NIN  (CFO_PAIRS),
      .W_IN (W_Q),
      .W_OUT(W_WORD_SUM)
    ) u_sum_re (
      .i_clk (i_clk),
      .i_load(load[8:6]),
      .i_data(part_re),
      .o_sum (word_re[p])
    );

    ib_sum_tree #(
      .NIN  (CFO_PAIRS),
      .W_IN (W_Q),
      .W_OUT(W_WORD_SUM)
    ) u_sum_im (
      .i_clk (i_clk),
      .i_load(load[8:6]),
      .i_data(part_im),
      .o_sum (word_im[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Interval accumulation
  // ---------------------------------------------------------------------------
  acc_t      [NPOL-1:0] acc_r;
  acc_wide_t [NPOL-1:0] wide_re;
  acc_wide_t [NPOL-1:0] wide_im;
  acc_t      [NPOL-1:0] acc_nxt;

  function automatic acc_part_t clip_acc(acc_wide_t value);
    if (value > acc_wide_t'(ACC_MAX)) return ACC_MAX;
    if (value < acc_wide_t'(ACC_MIN)) return ACC_MIN;
    return value[W_ACC-1:0];
  endfunction

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      if (first[ACC]) begin
        wide_re[p] = acc_wide_t'(word_re[p]);
        wide_im[p] = acc_wide_t'(word_im[p]);
      end else begin
        wide_re[p] = acc_wide_t'(acc_r[p].re) + acc_wide_t'(word_re[p]);
        wide_im[p] = acc_wide_t'(acc_r[p].im) + acc_wide_t'(word_im[p]);
      end
      acc_nxt[p].re = clip_acc(wide_re[p]);
      acc_nxt[p].im = clip_acc(wide_im[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
    end else if (load[ACC]) begin
      acc_r <= acc_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Vectors of a complete interval
  // ---------------------------------------------------------------------------
  logic               start_r;
  vector_t [NVEC-1:0] vector_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= 1'b0;
    end else begin
      start_r <= load[ACC+1] && last[ACC+1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (load[ACC+1] && last[ACC+1]) begin
      for (int p = 0; p < NPOL; p++) begin
        vector_r[p].re <= W_VECTOR'(acc_r[p].re);
        vector_r[p].im <= W_VECTOR'(acc_r[p].im);
      end
      vector_r[NPOL].re <= W_VECTOR'(acc_r[0].re) + W_VECTOR'(acc_r[1].re);
      vector_r[NPOL].im <= W_VECTOR'(acc_r[0].im) + W_VECTOR'(acc_r[1].im);
    end
  end

  // ---------------------------------------------------------------------------
  // Angles
  // ---------------------------------------------------------------------------
  logic [NVEC-1:0]              done;
  logic [NVEC-1:0][W_ANGLE-1:0] angle;

  for (genvar v = 0; v < NVEC; v++) begin : g_cordic
    ib_cfo_cordic u_cordic (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (start_r),
      .i_vector(vector_r[v]),
      .o_done  (done[v]),
      .o_angle (angle[v])
    );
  end

  // ---------------------------------------------------------------------------
  // Estimates, a quarter of the angle in turns per symbol
  // ---------------------------------------------------------------------------
  logic                           est_valid_r;
  logic        [  NPOL-1:0][31:0] est_r;
  logic signed [W_FREQ-1:0]       est_combined_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      est_valid_r    <= 1'b0;
      est_r          <= '0;
      est_combined_r <= '0;
    end else begin
      est_valid_r <= done[0];
      if (done[0]) begin
        for (int p = 0; p < NPOL; p++) begin
          est_r[p] <= {{2{angle[p][W_ANGLE-1]}}, angle[p], EST_SHIFT'(0)};
        end
        est_combined_r <= {{2{angle[NPOL][W_ANGLE-1]}}, angle[NPOL], EST_SHIFT'(0)};
      end
    end
  end

  assign o_est_valid    = est_valid_r;
  assign o_est          = est_r;
  assign o_est_combined = est_combined_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Accumulators move only with a word
  a_acc_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      load[ACC]
  ) |-> $stable(
      acc_r
  ));

  // A saturating sum moves in the direction of the word sum and never wraps
  for (genvar p = 0; p < NPOL; p++) begin : g_acc_check
    a_acc_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) load[ACC] && !first[ACC] |=> (($past(
        word_re[p]
    ) >= 0) ? (acc_r[p].re >= $past(
        acc_r[p].re
    )) : (acc_r[p].re <= $past(
        acc_r[p].re
    ))) && (($past(
        word_im[p]
    ) >= 0) ? (acc_r[p].im >= $past(
        acc_r[p].im
    )) : (acc_r[p].im <= $past(
        acc_r[p].im
    ))));
  end

  // The three CORDICs run in step
  a_cordic_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (done == '0) || (done == '1));

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_est_valid |-> !$isunknown(
      {o_est, o_est_combined}
  ));

  // The first word to reach the accumulator after reset starts an interval,
  // so the reset value of the accumulator is never read
  logic acc_loaded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) acc_loaded_r <= 1'b0;
    else if (load[ACC]) acc_loaded_r <= 1'b1;
  end

  a_acc_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load[ACC] && !acc_loaded_r |-> first[ACC]);

  a_acc_vector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load[ACC+1] && last[ACC+1] |-> acc_loaded_r);
`endif

endmodule
