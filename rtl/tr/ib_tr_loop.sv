// =============================================================================
// ib_tr_loop.sv : tone queue, phase error and PI loop filter
// =============================================================================

module ib_tr_loop
  import ib_pkg::*;
  import ib_tr_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Tone angles
  input logic                      i_angle_valid,
  input logic signed [W_ANGLE-1:0] i_angle,
  input logic                      i_angle_empty,

  // Word at the NCO, with its load, hold and position u(m)
  input logic           i_valid,
  input logic           i_load,
  input logic           i_hold,
  input logic [W_U-1:0] i_position,

  // Active gains, tracking level and base period
  input logic [W_SHIFT_GAIN-1:0] i_kp,
  input logic [W_SHIFT_GAIN-1:0] i_ki,
  input logic                    i_track,
  input logic [    W_PERIOD-1:0] i_period_base,

  // Loop offset of the period, stage m + 6
  output logic signed [W_DELTA-1:0] o_delta
);

  // ---------------------------------------------------------------------------
  // Types and constants
  // ---------------------------------------------------------------------------
  typedef logic signed [W_ERR-1:0] err_t;
  typedef logic signed [W_SCALED-1:0] scaled_t;
  typedef logic signed [W_INTEG-1:0] integ_t;
  typedef logic signed [W_FILTER-1:0] filter_t;
  typedef logic signed [W_LIMIT-1:0] limit_t;
  typedef logic [W_U-1:0] u_t;

  localparam int W_COUNT = W_TONE_PTR + 1;

  // Tracking shifts are KP + 1 and KI + 1, which halve both gains. KI + 2 would
  // keep the damping and lower the period noise further, but then the locked
  // loop no longer follows 0.25 symbol of jitter at 1/1024 of the word rate.
  // The shifts are one bit wider than the settings, so they never saturate.
  localparam int W_SHIFT_TRACK = W_SHIFT_GAIN + 1;
  localparam int TRACK_KP_STEP = 1;
  localparam int TRACK_KI_STEP = 1;

  localparam filter_t INTEG_HIGH = filter_t'(INTEG_MAX);
  localparam filter_t INTEG_LOW = -filter_t'(INTEG_MAX);

  if (LOOP_GAIN >= (longint'(1) << W_GAIN)) begin : g_gain_check
    $error("loop gain exceeds its width");
  end

  // ---------------------------------------------------------------------------
  // Tone queue
  // ---------------------------------------------------------------------------
  tone_entry_t                  queue_r     [TONE_DEPTH];
  logic        [W_TONE_PTR-1:0] write_ptr_r;
  logic        [W_TONE_PTR-1:0] read_ptr_r;
  logic        [   W_COUNT-1:0] count_r;
  logic                         push;
  logic                         pop;
  tone_entry_t                  head;

  assign push = i_angle_valid && (count_r < W_COUNT'(TONE_DEPTH));
  assign pop  = i_valid && (count_r != '0);
  assign head = queue_r[read_ptr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      count_r     <= '0;
    end else begin
      if (push) write_ptr_r <= write_ptr_r + 1'b1;
      if (pop) read_ptr_r <= read_ptr_r + 1'b1;
      count_r <= count_r + W_COUNT'(push) - W_COUNT'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      queue_r[write_ptr_r] <= '{empty: i_angle_empty, angle: i_angle};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage m: angle and position of the word
  // ---------------------------------------------------------------------------
  logic                      take_valid;
  logic                      take_valid_r;
  logic signed [W_ANGLE-1:0] theta_r;
  u_t                        position_r;

  assign take_valid = pop && !head.empty && !i_hold;

  // A load empties the later stages, so only the loading word's own entry
  // survives it
  logic flush;
  assign flush = !i_rst_n || (i_valid && i_load);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_valid_r <= 1'b0;
      theta_r      <= '0;
      position_r   <= '0;
    end else if (i_valid) begin
      take_valid_r <= take_valid;
      theta_r      <= head.angle;
      position_r   <= i_position;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage m + 1: phase error in turns
  // ---------------------------------------------------------------------------
  logic error_valid_r;
  err_t error_r;
  err_t error_sum;

  // Modulo one turn, so the error wraps by design
  assign error_sum = err_t'(ERR_OFFSET) - theta_r - err_t'(position_r) + err_t'(position_r >> 3);

  always_ff @(posedge i_clk) begin
    if (flush) begin
      error_valid_r <= 1'b0;
      error_r       <= '0;
    end else if (i_valid) begin
      error_valid_r <= take_valid_r;
      error_r       <= error_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage m + 2: scaled error
  // ---------------------------------------------------------------------------
  logic    scaled_valid_r;
  scaled_t scaled_r;

  always_ff @(posedge i_clk) begin
    if (flush) begin
      scaled_valid_r <= 1'b0;
      scaled_r       <= '0;
    end else if (i_valid) begin
      scaled_valid_r <= error_valid_r;
      scaled_r       <= scaled_t'(error_r) * scaled_t'(LOOP_GAIN);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage m + 3: proportional and integral terms
  // ---------------------------------------------------------------------------
  logic                        term_valid_r;
  scaled_t                     prop_r;
  scaled_t                     integ_step_r;
  scaled_t                     prop_shift;
  scaled_t                     integ_shift;
  logic    [W_SHIFT_TRACK-1:0] kp_shift;
  logic    [W_SHIFT_TRACK-1:0] ki_shift;

  // Tracking gains
  assign kp_shift    = W_SHIFT_TRACK'(i_kp) + (i_track ? W_SHIFT_TRACK'(TRACK_KP_STEP) : '0);
  assign ki_shift    = W_SHIFT_TRACK'(i_ki) + (i_track ? W_SHIFT_TRACK'(TRACK_KI_STEP) : '0);

  // Shifted on their own, so that a mux with zero cannot make them unsigned
  assign prop_shift  = scaled_r >>> kp_shift;
  assign integ_shift = scaled_r >>> ki_shift;

  always_ff @(posedge i_clk) begin
    if (flush) begin
      term_valid_r <= 1'b0;
      prop_r       <= '0;
      integ_step_r <= '0;
    end else if (i_valid) begin
      term_valid_r <= scaled_valid_r;
      prop_r       <= scaled_valid_r ? prop_shift : scaled_t'(0);
      integ_step_r <= scaled_valid_r ? integ_shift : scaled_t'(0);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage m + 4: integrator
  // ---------------------------------------------------------------------------
  integ_t  integ_r;
  scaled_t prop2_r;
  filter_t integ_sum;
  integ_t  integ_nxt;

  always_comb begin
    integ_sum = filter_t'(integ_r) + filter_t'(integ_step_r);
    if (integ_sum > INTEG_HIGH) begin
      integ_nxt = integ_t'(INTEG_HIGH);
    end else if (integ_sum < INTEG_LOW) begin
      integ_nxt = integ_t'(INTEG_LOW);
    end else begin
      integ_nxt = integ_t'(integ_sum);
    end
  end

  always_ff @(posedge i_clk) begin
    if (flush) begin
      integ_r <= '0;
      prop2_r <= '0;
    end else if (i_valid) begin
      if (term_valid_r) integ_r <= integ_nxt;
      prop2_r <= prop_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage m + 5: filter sum
  // ---------------------------------------------------------------------------
  filter_t sum_r;

  always_ff @(posedge i_clk) begin
    if (flush) begin
      sum_r <= '0;
    end else if (i_valid) begin
      sum_r <= filter_t'(integ_r) + filter_t'(prop2_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage m + 6: clamp to the period range
  // ---------------------------------------------------------------------------
  limit_t limit_low_r;
  limit_t limit_high_r;
  limit_t clamped;

  always_ff @(posedge i_clk) begin
    limit_low_r  <= (limit_t'(PERIOD_MIN) - limit_t'({1'b0, i_period_base})) <<< DELTA_FRAC;
    limit_high_r <= (limit_t'(PERIOD_MAX) - limit_t'({1'b0, i_period_base})) <<< DELTA_FRAC;
  end

  always_comb begin
    if (limit_t'(sum_r) < limit_low_r) begin
      clamped = limit_low_r;
    end else if (limit_t'(sum_r) > limit_high_r) begin
      clamped = limit_high_r;
    end else begin
      clamped = limit_t'(sum_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (flush) begin
      o_delta <= '0;
    end else if (i_valid) begin
      o_delta <= W_DELTA'(clamped >>> DELTA_FRAC);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Queue occupancy and no overflow
  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= W_COUNT'(TONE_DEPTH));

  a_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_angle_valid |-> count_r < W_COUNT'(TONE_DEPTH));

  a_queue_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> !$isunknown(head));

  // Integrator saturates and never wraps
  a_integ_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (filter_t'(integ_r) <= INTEG_HIGH) && (filter_t'(integ_r) >= INTEG_LOW));

  a_integ_saturate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && term_valid_r && !i_load |=> ($past(
      integ_sum
  ) > INTEG_HIGH) ? (integ_r == integ_t'(INTEG_HIGH)) : ($past(
      integ_sum
  ) < INTEG_LOW) ? (integ_r == integ_t'(INTEG_LOW)) : (filter_t'(integ_r) == $past(
      integ_sum
  )));

  // The integrator moves only on an update that started from a valid tone
  a_integ_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      flush
  ) && $changed(
      integ_r
  ) |-> $past(
      i_valid && term_valid_r
  ));

  // Without lock the filter uses the settings, and the tracking shifts stay
  // inside the scaled error
  a_acquire_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_track |-> (int'(kp_shift) == int'(i_kp)) && (int'(ki_shift) == int'(i_ki)));

  a_track_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(kp_shift) < W_SCALED) && (int'(ki_shift) < W_SCALED));

  a_take_tone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_valid |-> pop && !head.empty);

  // The offset keeps the period inside its range
  a_delta_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      i_rst_n
  ) && $stable(
      i_period_base
  )) |-> (longint'(i_period_base) + longint'(o_delta) >= PERIOD_MIN) &&
      (longint'(i_period_base) + longint'(o_delta) <= PERIOD_MAX));

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_delta, integ_r, count_r}
  ));
`endif

endmodule
