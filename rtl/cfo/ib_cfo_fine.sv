// =============================================================================
// ib_cfo_fine.sv : frequency term from the phase search
// =============================================================================

module ib_cfo_fine
  import ib_pkg::*;
  import ib_cfo_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Words entering the unit and the phases that come back for them
  input logic                   i_valid,
  input ib_cpr_pkg::cpr_phase_t i_phase,

  // Settings and loop state
  input logic [W_FINE_SHIFT-1:0] i_shift,
  input logic [W_FINE_SHIFT-1:0] i_shift_pending,
  input logic                    i_shift_load,
  input logic                    i_enable,
  input logic                    i_nco_load,
  input logic                    i_start,
  input logic                    i_taken,

  output logic                     o_pending,
  output logic signed [W_FREQ-1:0] o_step,

  // Report stages for the keep decision
  output logic o_diff_valid,
  output logic [NPOL-1:0][ib_cpr_pkg::NSEG-1:0][ib_cpr_pkg::W_PHASE_CPR-1:0] o_diff,
  output logic [ib_cpr_pkg::W_PHASE_CPR + $clog2(NPOL * ib_cpr_pkg::NSEG + 1)-1:0] o_advance,
  output logic o_accept,
  output logic o_fresh
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int NSEG = ib_cpr_pkg::NSEG;
  localparam int W_PH = ib_cpr_pkg::W_PHASE_CPR;
  localparam int NTERM = NPOL * NSEG;
  localparam int W_ADVANCE = W_PH + $clog2(NTERM + 1);
  localparam int W_PRODUCT = W_ADVANCE + W_FINE_SCALE;
  localparam int W_SUM = W_FREQ + 1;

  // round(2^21 / S): a word advance in 1/2048 turn, summed over both
  // polarizations, times this scale is twice the frequency error in Q0.32
  localparam int FINE_SCALE = ((1 << 22) / S + 1) / 2;

  typedef logic [W_PH-1:0] seg_phase_t;
  typedef logic signed [W_PH-1:0] seg_diff_t;
  typedef logic signed [W_ADVANCE-1:0] advance_t;
  typedef logic signed [W_PRODUCT-1:0] product_t;
  typedef logic signed [W_SUM-1:0] sum_t;
  typedef logic signed [W_FREQ-1:0] freq_t;
  typedef logic [W_FLIGHT-1:0] flight_t;

  localparam freq_t STEP_MAX = freq_t'(FREQ_LIMIT);
  localparam freq_t STEP_MIN = -freq_t'(FREQ_LIMIT);

  if (FINE_SCALE >= (1 << (W_FINE_SCALE - 1))) begin : g_scale_check
    $error("fine scale does not fit its width");
  end

  // ---------------------------------------------------------------------------
  // Phase register and previous segment end
  // ---------------------------------------------------------------------------
  seg_phase_t [NPOL-1:0][NSEG-1:0] phase_r;
  seg_phase_t [NPOL-1:0]           previous_r;
  logic                            phase_valid_r;

  always_ff @(posedge i_clk) begin
    if (i_phase.valid) begin
      phase_r <= i_phase.phase;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_valid_r <= 1'b0;
      previous_r    <= '0;
    end else begin
      phase_valid_r <= i_phase.valid;
      if (phase_valid_r) begin
        for (int p = 0; p < NPOL; p++) begin
          previous_r[p] <= phase_r[p][NSEG-1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Segment differences
  // ---------------------------------------------------------------------------
  // Differences are taken modulo one turn, from -1/2 to 1/2. The phase search
  // gives up long before a segment turns by half a turn, and a cycle slip
  // adds a quarter turn to one difference.
  seg_diff_t [NPOL-1:0][NSEG-1:0] diff_r;
  logic                           diff_valid_r;

  always_ff @(posedge i_clk) begin
    if (phase_valid_r) begin
      for (int p = 0; p < NPOL; p++) begin
        for (int i = 0; i < NSEG; i++) begin
          seg_phase_t earlier;
          earlier = (i == 0) ? previous_r[p] : phase_r[p][(i+NSEG-1)%NSEG];
          diff_r[p][i] <= seg_diff_t'(phase_r[p][i] - earlier);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Word advance of both polarizations
  // ---------------------------------------------------------------------------
  advance_t advance_r;
  logic     advance_valid_r;

  always_ff @(posedge i_clk) begin
    if (diff_valid_r) begin
      advance_t total;
      total = '0;
      for (int p = 0; p < NPOL; p++) begin
        for (int i = 0; i < NSEG; i++) begin
          total = total + advance_t'(diff_r[p][i]);
        end
      end
      advance_r <= total;
    end
  end

  // ---------------------------------------------------------------------------
  // Frequency error in Q0.32
  // ---------------------------------------------------------------------------
  product_t product_r;
  logic     product_valid_r;

  always_ff @(posedge i_clk) begin
    if (advance_valid_r) begin
      product_r <= advance_r * product_t'(FINE_SCALE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diff_valid_r    <= 1'b0;
      advance_valid_r <= 1'b0;
      product_valid_r <= 1'b0;
    end else begin
      diff_valid_r    <= phase_valid_r;
      advance_valid_r <= diff_valid_r;
      product_valid_r <= advance_valid_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Words in flight and blanking after an NCO load
  // ---------------------------------------------------------------------------
  // Every word that was derotated before a load still has its phase on the
  // way back, and the first word after the load shares a window with them.
  // These reports are dropped, one per word, so no correction formed from the
  // old frequency reaches the new one. A start drops them too, for the keep
  // decision, because they were equalized before the outputs separated.
  flight_t flight_r;
  flight_t blank_r;
  flight_t flight_nxt;
  logic    accept;
  logic    use_step;

  assign accept   = product_valid_r;
  assign use_step = accept && (blank_r == '0) && i_enable;
  // The count saturates, which only matters when nothing returns the phases
  always_comb begin
    flight_nxt = flight_r;
    if (i_valid && !accept && !(&flight_r)) begin
      flight_nxt = flight_r + 1'b1;
    end else if (accept && !i_valid && (flight_r != '0)) begin
      flight_nxt = flight_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
      blank_r  <= '0;
    end else begin
      flight_r <= flight_nxt;
      if (i_nco_load || i_start) begin
        blank_r <= flight_nxt - flight_t'(i_valid) + flight_t'(BLANK_EXTRA);
      end else if (accept && (blank_r != '0)) begin
        blank_r <= blank_r - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pending step
  // ---------------------------------------------------------------------------
  // Steps wait here for the next word that the NCO does not load otherwise.
  // The sum saturates at the frequency limit.
  localparam int NSHIFT = 1 << W_FINE_SHIFT;

  product_t [NSHIFT-1:0] shifted;
  sum_t     [NSHIFT-1:0] sum_alone;
  sum_t     [NSHIFT-1:0] sum;
  freq_t    [NSHIFT-1:0] step_alone;
  freq_t    [NSHIFT-1:0] step_held;
  freq_t                 alone_active;
  freq_t                 alone_pending;
  freq_t                 held_active;
  freq_t                 held_pending;
  freq_t                 step_alone_word;
  freq_t                 step_held_word;
  freq_t                 step_r;
  logic                  pending_r;

  function automatic freq_t saturate(sum_t value);
    return (value > sum_t'(STEP_MAX)) ? STEP_MAX : (value < sum_t'(STEP_MIN)) ? STEP_MIN : freq_t'(value);
  endfunction

  // The shift of an epoch word comes from the pending settings, and the load
  // that picks them follows the valid input late in the clock. Every shift
  // therefore gets its own adder and saturation from registers alone. Both
  // shift sources select ahead of the load, and the load and the taken flag
  // only pick one of four.
  always_comb begin
    for (int k = 0; k < NSHIFT; k++) begin
      shifted[k]   = product_r >>> (k + 1);
      sum_alone[k] = sum_t'(shifted[k]);
      sum[k]       = sum_alone[k];
      if (pending_r) begin
        sum[k] = sum[k] + sum_t'(step_r);
      end
      step_alone[k] = saturate(sum_alone[k]);
      step_held[k]  = saturate(sum[k]);
    end
  end

  assign alone_active    = step_alone[i_shift];
  assign alone_pending   = step_alone[i_shift_pending];
  assign held_active     = step_held[i_shift];
  assign held_pending    = step_held[i_shift_pending];
  assign step_alone_word = i_shift_load ? alone_pending : alone_active;
  assign step_held_word  = i_shift_load ? held_pending : held_active;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r    <= '0;
      pending_r <= 1'b0;
    end else if (i_nco_load || !i_enable) begin
      step_r    <= '0;
      pending_r <= 1'b0;
    end else if (use_step) begin
      step_r    <= i_taken ? step_alone_word : step_held_word;
      pending_r <= 1'b1;
    end else if (i_taken) begin
      step_r    <= '0;
      pending_r <= 1'b0;
    end
  end

  assign o_pending    = pending_r;
  assign o_step       = step_r;

  assign o_diff_valid = diff_valid_r;
  assign o_diff       = diff_r;
  assign o_advance    = advance_r;
  assign o_accept     = accept;
  assign o_fresh      = (blank_r == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  if (W_FLIGHT < $clog2(LAT_CFO + LAT_CPR + 8)) begin : g_flight_check
    $error("word count in flight is too narrow for the loop latency");
  end

  // Every word sends exactly one phase back, so the count stays small
  a_flight_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_enable |-> (flight_r < flight_t'(LAT_CFO + LAT_CPR + 8)));

  // No step waits while the term is off or right after a load
  a_off_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_nco_load || !i_enable
  ) |-> !pending_r && (step_r == '0));

  // The pending step stays within the frequency limit
  a_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (step_r <= STEP_MAX) && (step_r >= STEP_MIN));

  // The NCO takes only a waiting step
  a_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_taken |-> pending_r);

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {pending_r, step_r, flight_r, blank_r}
  ));
`endif

endmodule
