// =============================================================================
// ib_tr_nco.sv : timing NCO and lane positions
// =============================================================================

module ib_tr_nco
  import ib_pkg::*;
  import ib_tr_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Word at the input and NCO load with it
  input logic i_valid,
  input logic i_take,
  input logic i_restart,

  // Pending settings, and the active phase for a restart
  input logic [W_PERIOD-1:0] i_period,
  input logic [  W_FRAC-1:0] i_phase,
  input logic [  W_FRAC-1:0] i_phase_active,

  // Loop offset of the period
  input logic signed [W_DELTA-1:0] i_delta,

  // Position u(m) of the word at the input, for the loop
  output logic [     W_U-1:0] o_position,
  output logic [W_PERIOD-1:0] o_period_base,

  // Stage 1, loaded with the word
  output logic [  W_LANE-1:0]              o_count,
  output logic [   LANES-1:0][  RANGE-1:0] o_sel,
  output logic [   LANES-1:0][  RANGE-1:0] o_sel_half,
  output logic [   LANES-1:0][MU_BITS-1:0] o_mu,
  output logic [   LANES-1:0][MU_BITS-1:0] o_mu_half,
  output logic [W_PERIOD-1:0]              o_period
);

  // ---------------------------------------------------------------------------
  // Types and constants
  // ---------------------------------------------------------------------------
  typedef logic signed [W_POS-1:0] pos_t;

  localparam pos_t BLOCK = pos_t'(P) <<< W_FRAC;

  // ---------------------------------------------------------------------------
  // Pending period and phase, three stages
  // ---------------------------------------------------------------------------
  logic [W_PERIOD-1:0] period_clamp;
  logic [W_PERIOD-1:0] period_pend_r;
  logic [W_PERIOD-1:0] period_pend2_r;
  logic [W_PERIOD-1:0] period_pend3_r;
  pos_t                phase_pend_r;
  pos_t                phase_pend2_r;
  pos_t                phase_pend3_r;
  pos_t [     LANES:0] low_part_r;
  pos_t [     LANES:0] high_part_r;
  pos_t [     LANES:0] step_pend_r;
  pos_t [   LANES-1:0] half_pend_r;

  always_comb begin
    if (i_period < W_PERIOD'(PERIOD_MIN)) begin
      period_clamp = W_PERIOD'(PERIOD_MIN);
    end else if (i_period > W_PERIOD'(PERIOD_MAX)) begin
      period_clamp = W_PERIOD'(PERIOD_MAX);
    end else begin
      period_clamp = i_period;
    end
  end

  // Lane multiples of the period, split by nibble of the lane index
  for (genvar i = 0; i <= LANES; i++) begin : g_part
    localparam int LOW_DIGIT = i % 16;
    localparam int HIGH_DIGIT = i / 16;

    always_ff @(posedge i_clk) begin
      low_part_r[i]  <= pos_t'(LOW_DIGIT) * (pos_t'(period_pend_r) <<< 4);
      high_part_r[i] <= pos_t'(HIGH_DIGIT) * (pos_t'(period_pend_r) <<< 8);
    end
  end

  always_ff @(posedge i_clk) begin
    period_pend_r  <= period_clamp;
    phase_pend_r   <= pos_t'(i_phase) + pos_t'(MU_HALF_LSB);

    period_pend2_r <= period_pend_r;
    phase_pend2_r  <= phase_pend_r;

    period_pend3_r <= period_pend2_r;
    phase_pend3_r  <= phase_pend2_r;
    for (int i = 0; i <= LANES; i++) begin
      step_pend_r[i] <= low_part_r[i] + high_part_r[i] - BLOCK;
    end
    for (int i = 0; i < LANES; i++) begin
      half_pend_r[i] <= low_part_r[i] + high_part_r[i] + (pos_t'(period_pend2_r) <<< 3) - BLOCK;
    end
  end

  // ---------------------------------------------------------------------------
  // Base period and steps of the last load
  // ---------------------------------------------------------------------------
  logic [W_PERIOD-1:0] period_r;
  pos_t [     LANES:0] step_r;
  pos_t [   LANES-1:0] half_r;
  pos_t                restart_position_r;

  logic                take;
  logic                restart;
  logic                reload;

  // The load goes on for the depth of the pending stages after the release,
  // so the last load holds the settings of the last clock in reset. No word
  // reaches the unit in those clocks, because it would first pass the whole
  // dispersion compensator.
  localparam int PEND_STAGES = 3;

  logic [PEND_STAGES-1:0] settle_r;
  logic                   settle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '1;
    end else begin
      settle_r <= settle_r << 1;
    end
  end

  assign settle  = !i_rst_n || settle_r[PEND_STAGES-1];
  assign take    = settle || (i_valid && i_take);
  assign restart = i_valid && i_restart && !i_take;
  assign reload  = take || restart;

  always_ff @(posedge i_clk) begin
    if (take) begin
      period_r <= period_pend3_r;
      step_r   <= step_pend_r;
      half_r   <= half_pend_r;
    end
  end

  always_ff @(posedge i_clk) begin
    restart_position_r <= pos_t'(i_phase_active) + pos_t'(MU_HALF_LSB);
  end

  // ---------------------------------------------------------------------------
  // Loop offset multiples, two word stages
  // ---------------------------------------------------------------------------
  pos_t [  LANES:0] offset_low_r;
  pos_t [  LANES:0] offset_high_r;
  pos_t             offset_half_r;
  pos_t             offset_r;
  pos_t [  LANES:0] loop_step_r;
  pos_t [LANES-1:0] loop_half_r;
  pos_t             loop_offset_r;

  for (genvar i = 0; i <= LANES; i++) begin : g_offset
    localparam int LOW_DIGIT = i % 16;
    localparam int HIGH_DIGIT = i / 16;

    always_ff @(posedge i_clk) begin
      if (reload) begin
        offset_low_r[i]  <= '0;
        offset_high_r[i] <= '0;
      end else if (i_valid) begin
        offset_low_r[i]  <= pos_t'(LOW_DIGIT) * (pos_t'(i_delta) <<< 4);
        offset_high_r[i] <= pos_t'(HIGH_DIGIT) * (pos_t'(i_delta) <<< 8);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (reload) begin
      offset_half_r <= '0;
      offset_r      <= '0;
    end else if (i_valid) begin
      offset_half_r <= pos_t'(i_delta) <<< 3;
      offset_r      <= pos_t'(i_delta);
    end
  end

  // Steps of the running period, base steps after a load
  always_ff @(posedge i_clk) begin
    if (take) begin
      loop_step_r   <= step_pend_r;
      loop_half_r   <= half_pend_r;
      loop_offset_r <= '0;
    end else if (restart) begin
      loop_step_r   <= step_r;
      loop_half_r   <= half_r;
      loop_offset_r <= '0;
    end else if (i_valid) begin
      for (int i = 0; i <= LANES; i++) begin
        loop_step_r[i] <= step_r[i] + offset_low_r[i] + offset_high_r[i];
      end
      for (int i = 0; i < LANES; i++) begin
        loop_half_r[i] <= half_r[i] + offset_low_r[i] + offset_high_r[i] + offset_half_r;
      end
      loop_offset_r <= offset_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Steps and position of the word
  // ---------------------------------------------------------------------------
  pos_t [  LANES:0] step;
  pos_t [LANES-1:0] half;
  pos_t             position_r;
  pos_t             position_nxt;
  pos_t             position;

  assign step     = take ? step_pend_r : (restart ? step_r : loop_step_r);
  assign half     = take ? half_pend_r : (restart ? half_r : loop_half_r);
  assign position = take ? phase_pend3_r : (restart ? restart_position_r : position_r);

  // ---------------------------------------------------------------------------
  // Lane instants and symbol count
  // ---------------------------------------------------------------------------
  pos_t [   LANES:0] instant;
  pos_t [ LANES-1:0] instant_half;
  logic [   LANES:0] early;
  logic [   LANES:0] first_late;
  logic [W_LANE-1:0] count;

  always_comb begin
    for (int i = 0; i <= LANES; i++) begin
      instant[i] = position + step[i];
      early[i]   = instant[i][W_POS-1];
    end
    for (int i = 0; i < LANES; i++) begin
      instant_half[i] = position + half[i];
    end
  end

  // Early lanes form a prefix, so the first late lane marks the count
  always_comb begin
    position_nxt = '0;
    count        = '0;
    for (int i = 0; i <= LANES; i++) begin
      first_late[i] = !early[i] && (i == 0 || early[(i>0)?i-1 : 0]);
      if (first_late[i]) begin
        position_nxt = position_nxt | instant[i];
        count        = count | W_LANE'(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (settle) begin
      position_r <= phase_pend3_r;
    end else if (i_valid) begin
      position_r <= position_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1 lane outputs
  // ---------------------------------------------------------------------------
  // Lanes without a symbol select basepoint 0, to keep their taps in range.
  // The basepoint leaves decoded, because each select line of a lane drives
  // every tap multiplexer of its four channels.
  logic [LANES-1:0][W_SEL-1:0] sel;
  logic [LANES-1:0][W_SEL-1:0] sel_half;
  logic [LANES-1:0][RANGE-1:0] sel_hot;
  logic [LANES-1:0][RANGE-1:0] sel_half_hot;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      sel[i] = early[i] ? W_SEL'((instant[i] >>> W_FRAC) + pos_t'(lane_offset(i))) : '0;
      sel_half[i] = early[i] ? W_SEL'((instant_half[i] >>> W_FRAC) + pos_t'(lane_offset(i))) : '0;
      sel_hot[i] = RANGE'(1) << sel[i];
      sel_half_hot[i] = RANGE'(1) << sel_half[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_count <= '0;
    end else if (i_valid) begin
      o_count <= count;
    end
  end

  // Lane registers
  logic [LANES-1:0][  RANGE-1:0] sel_r;
  logic [LANES-1:0][  RANGE-1:0] sel_half_r;
  logic [LANES-1:0][MU_BITS-1:0] mu_r;
  logic [LANES-1:0][MU_BITS-1:0] mu_half_r;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_valid) begin
      for (int i = 0; i < LANES; i++) begin
        sel_r[i]      <= sel_hot[i];
        sel_half_r[i] <= sel_half_hot[i];
        mu_r[i]       <= instant[i][W_FRAC-1-:MU_BITS];
        mu_half_r[i]  <= instant_half[i][W_FRAC-1-:MU_BITS];
      end
    end
  end

  assign o_sel      = sel_r;
  assign o_sel_half = sel_half_r;
  assign o_mu       = mu_r;
  assign o_mu_half  = mu_half_r;

  // Period shown: the base period plus the offset in use
  always_ff @(posedge i_clk) begin
    if (take) begin
      o_period <= period_pend3_r;
    end else if (restart) begin
      o_period <= period_r;
    end else begin
      o_period <= W_PERIOD'(pos_t'(period_r) + loop_offset_r);
    end
  end

  // Positions lie in [0, 2 samples), so the bits above are zero
  assign o_position    = position[W_FRAC-W_ERR+:W_U];
  assign o_period_base = period_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The last lane is always late, so a word never has more than LANES symbols
  a_last_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !early[LANES]);

  // Early lanes form a prefix
  a_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot(first_late));

  // Selected basepoints stay inside the lane window
  for (genvar i = 0; i < LANES; i++) begin : g_range
    pos_t base;
    pos_t base_half;
    assign base      = (instant[i] >>> W_FRAC) + pos_t'(lane_offset(i));
    assign base_half = (instant_half[i] >>> W_FRAC) + pos_t'(lane_offset(i));

    a_sel_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && early[i] |-> (base >= 0) && (base < pos_t'(RANGE)) && (base_half >= 0) && (base_half < pos_t'(RANGE)));
  end

  // The next position lies inside one period
  pos_t period_now;
  assign period_now = take ? pos_t'(period_pend3_r) : (restart ? pos_t'(period_r) : pos_t'(period_r) + loop_offset_r);

  a_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (position_nxt >= 0) && (position_nxt < (period_now <<< 4)));

  // The running period stays inside the clamp
  a_period_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (period_now >= pos_t'(PERIOD_MIN)) && (period_now <= pos_t'(PERIOD_MAX)));

  // A load starts from the base period
  a_reload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reload |=> loop_offset_r == '0);

  // No word arrives while the load runs on after the release
  a_settle_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settle |-> !i_valid);

  // Pending settings settle before they are taken
  a_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_take |-> (period_pend3_r == period_pend_r) && (phase_pend3_r == phase_pend_r));
`endif

endmodule
