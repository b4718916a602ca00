// =============================================================================
// ib_cfo_keep.sv : keep decision from the phase-search reports
// =============================================================================

module ib_cfo_keep
  import ib_pkg::*;
  import ib_cfo_pkg::*;
#(
  parameter int NSEG      = ib_cpr_pkg::NSEG,
  parameter int W_PH      = ib_cpr_pkg::W_PHASE_CPR,
  parameter int W_ADVANCE = W_PH + $clog2(NPOL * NSEG + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Segment differences of a report, and its advance one clock later
  input logic                                            i_diff_valid,
  input logic signed [     NPOL-1:0][NSEG-1:0][W_PH-1:0] i_diff,
  input logic signed [W_ADVANCE-1:0]                     i_advance,

  // The report in the accept stage is not blanked
  input logic i_accept,
  input logic i_fresh,
  input logic i_clear,

  output logic o_keep
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int NTERM = NPOL * NSEG;
  localparam int BLOCK = block_words();
  localparam int W_COUNT = $clog2(BLOCK);
  localparam int W_CLIP = $clog2(KEEP_CLIP + 1);
  localparam int W_REPORT = W_CLIP + $clog2(NTERM + 1);
  localparam int LIMIT = KEEP_LIMIT * NTERM * BLOCK;

  typedef logic signed [W_PH-1:0] seg_diff_t;
  typedef logic [W_CLIP-1:0] depart_t;
  typedef logic [W_REPORT-1:0] report_t;
  typedef logic signed [W_ADVANCE-1:0] advance_t;
  typedef logic signed [W_KEEP_SUM-1:0] keep_sum_t;
  typedef logic [W_COUNT-1:0] count_t;

  function automatic int block_words();
    int words;
    words = 1;
    while (words * NSEG < KEEP_SEGMENTS) begin
      words = words * 2;
    end
    return words;
  endfunction

  if (LIMIT >= (1 << (W_KEEP_SUM - 1)) || BLOCK < 2) begin : g_width_check
    $error("keep sums do not fit their width");
  end

  // ---------------------------------------------------------------------------
  // Departure of each segment from the line of the one before
  // ---------------------------------------------------------------------------
  // The previous difference of the first segment is the last one of the
  // report before, blanked or not, so the seam is measured on every report.
  seg_diff_t [NPOL-1:0]           last_r;
  depart_t   [NPOL-1:0][NSEG-1:0] depart_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= '0;
    end else if (i_diff_valid) begin
      for (int p = 0; p < NPOL; p++) begin
        last_r[p] <= i_diff[p][NSEG-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_diff_valid) begin
      for (int p = 0; p < NPOL; p++) begin
        for (int i = 0; i < NSEG; i++) begin
          seg_diff_t            earlier;
          seg_diff_t            turn;
          logic      [W_PH-1:0] size;
          earlier = (i == 0) ? last_r[p] : seg_diff_t'(i_diff[p][i-1]);
          turn    = seg_diff_t'(i_diff[p][i]) - earlier;
          size    = turn[W_PH-1] ? W_PH'(-turn) : W_PH'(turn);
          depart_r[p][i] <= (size > W_PH'(KEEP_CLIP)) ? depart_t'(KEEP_CLIP) : depart_t'(size);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Report sums
  // ---------------------------------------------------------------------------
  logic     depart_valid_r;
  report_t  report_r;
  advance_t report_advance_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      depart_valid_r <= 1'b0;
    end else begin
      depart_valid_r <= i_diff_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (depart_valid_r) begin
      report_t total;
      total = '0;
      for (int p = 0; p < NPOL; p++) begin
        for (int i = 0; i < NSEG; i++) begin
          total = total + report_t'(depart_r[p][i]);
        end
      end
      report_r         <= total;
      report_advance_r <= i_advance;
    end
  end

  // ---------------------------------------------------------------------------
  // Block sums
  // ---------------------------------------------------------------------------
  keep_sum_t depart_sum_r;
  keep_sum_t advance_sum_r;
  keep_sum_t depart_total_r;
  keep_sum_t advance_total_r;
  count_t    count_r;
  logic      done_r;
  logic      use_report;

  assign use_report = i_accept && i_fresh;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      depart_sum_r    <= '0;
      advance_sum_r   <= '0;
      depart_total_r  <= '0;
      advance_total_r <= '0;
      count_r         <= '0;
      done_r          <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (use_report) begin
        if (count_r == count_t'(BLOCK - 1)) begin
          depart_total_r  <= depart_sum_r + keep_sum_t'(report_r);
          advance_total_r <= advance_sum_r + keep_sum_t'(report_advance_r);
          depart_sum_r    <= '0;
          advance_sum_r   <= '0;
          count_r         <= '0;
          done_r          <= 1'b1;
        end else begin
          depart_sum_r  <= depart_sum_r + keep_sum_t'(report_r);
          advance_sum_r <= advance_sum_r + keep_sum_t'(report_advance_r);
          count_r       <= count_r + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Keep level
  // ---------------------------------------------------------------------------
  localparam keep_sum_t KEEP_MAX = keep_sum_t'(LIMIT);

  logic keep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      keep_r <= 1'b0;
    end else if (done_r) begin
      keep_r <= (depart_total_r <= KEEP_MAX)
             && (advance_total_r <= KEEP_MAX) && (advance_total_r >= -KEEP_MAX);
    end
  end

  assign o_keep = keep_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The report sums arrive one clock ahead of the accept stage
  a_report_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> $past(depart_valid_r));

  // A block ends with its last report, and only then
  a_block_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |-> $past(
      use_report
  ) && ($past(
      count_r
  ) == count_t'(BLOCK - 1)));

  // A clear leaves no level and no partial block
  a_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear |=> !keep_r && (count_r == '0) && !done_r);

  a_sum_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (depart_sum_r >= 0) && (depart_sum_r <= keep_sum_t'(KEEP_CLIP * NTERM * BLOCK)));

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({keep_r, count_r, done_r}));
`endif

endmodule
