// =============================================================================
// ib_eq_mode.sv : equalizer powers, step gear and error mode switch
// =============================================================================

module ib_eq_mode
  import ib_pkg::*;
#(
  parameter int W_ERR  = 16,
  parameter int NSTAGE = 11
) (
  input logic i_clk,
  input logic i_rst_n,

  // Stage valids, input words counted for the input average, word events
  input logic [NSTAGE-1:0] i_stage,
  input logic              i_count_input,
  input logic              i_start,
  input logic              i_kept_power,
  input logic              i_kept,
  input logic              i_update,

  // Switch settings and middle RDE radius
  input logic [15:0] i_switch_err,
  input logic [15:0] i_switch_words,
  input logic [15:0] i_radius_middle,

  // Powers of the four statistics lanes
  input logic        [2*W_SYM-1:0] i_power    [4][NPOL],
  input logic signed [  W_ERR-1:0] i_rde_error[4][NPOL],
  input logic        [     2*WE:0] i_in_power [4],

  // Step gear, switch state now and in the next clock, and the met pulse
  output logic [     1:0]       o_gear,
  output logic                  o_rde,
  output logic                  o_rde_nxt,
  output logic                  o_met,
  output logic [NPOL-1:0][15:0] o_signal_pow,
  output logic [NPOL-1:0][15:0] o_error_pow
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int W_ACC = 20;  // power accumulators
  localparam int AVG_SHIFT = 4;
  localparam int AGE_FULL = 64;
  localparam int W_AGE = $clog2(AGE_FULL + 1);
  localparam int FILL = 16;  // words of the first input average
  localparam int W_FILL = $clog2(FILL + 1);

  // Input power bounds of the step gears, Q8.8 squared level units
  localparam logic [15:0] GEAR_HIGH = 16'd1536;  // 6.0
  localparam logic [15:0] GEAR_LOW = 16'd768;  // 3.0

  typedef enum logic {
    SWITCH_CMA = 1'b0,
    SWITCH_RDE = 1'b1
  } switch_e;

  switch_e        state_r;
  switch_e        state_nxt;
  logic    [ 1:0] gear_now;
  logic    [15:0] power_floor_r;

  always_ff @(posedge i_clk) begin
    power_floor_r <= i_radius_middle - (i_radius_middle >> 2);
  end

  // ---------------------------------------------------------------------------
  // Word powers
  // ---------------------------------------------------------------------------
  logic [ 2*W_SYM+1:0] signal_sum_r[NPOL];
  logic [ 2*W_ERR-1:0] error_sq_r  [NPOL] [4];
  logic [        15:0] signal_x_r  [NPOL];
  logic [        15:0] error_x_r   [NPOL];
  logic [ 2*W_ERR+1:0] error_sum   [NPOL];
  logic [2*W_ERR-11:0] error_scaled[NPOL];

  always_ff @(posedge i_clk) begin
    if (i_stage[7]) begin
      for (int p = 0; p < NPOL; p++) begin
        signal_sum_r[p] <= (2 * W_SYM + 2)'(i_power[0][p]) + (2 * W_SYM + 2)'(i_power[1][p])
                         + (2 * W_SYM + 2)'(i_power[2][p]) + (2 * W_SYM + 2)'(i_power[3][p]);
        for (int g = 0; g < 4; g++) begin
          error_sq_r[p][g] <= (2 * W_ERR)'((2 * W_ERR)'(i_rde_error[g][p])
                                         * (2 * W_ERR)'(i_rde_error[g][p]));
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      error_sum[p]    = (2 * W_ERR + 2)'(error_sq_r[p][0]) + (2 * W_ERR + 2)'(error_sq_r[p][1])
                      + (2 * W_ERR + 2)'(error_sq_r[p][2]) + (2 * W_ERR + 2)'(error_sq_r[p][3]);
      error_scaled[p] = error_sum[p][2*W_ERR+1:12];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_stage[8]) begin
      for (int p = 0; p < NPOL; p++) begin
        signal_x_r[p] <= 16'(signal_sum_r[p] >> (SYM_POWER_SHIFT + 2));
        error_x_r[p]  <= (error_scaled[p] > (2 * W_ERR - 10)'(16'hFFFF)) ? 16'hFFFF
                                                                         : 16'(error_scaled[p]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input power and step gear
  // ---------------------------------------------------------------------------
  // The average sums the first FILL words and then runs the same 1/16
  // recursion as the other powers, so it needs no start value. It follows the
  // channel rather than the taps, which is why starts and discards leave it
  // alone. Words that entered while the equalizer was held by the
  // acquisition are left out, because they can predate the front-end gain
  // preset.
  logic [  2*WE+2:0] input_sum_r;
  logic [      15:0] input_x_r;
  logic [ W_ACC-1:0] input_acc_r;
  logic [W_FILL-1:0] fill_r;
  logic [      15:0] input_pow;
  logic              input_full;

  always_ff @(posedge i_clk) begin
    if (i_stage[7]) begin
      input_sum_r <= (2 * WE + 3)'(i_in_power[0]) + (2 * WE + 3)'(i_in_power[1])
                   + (2 * WE + 3)'(i_in_power[2]) + (2 * WE + 3)'(i_in_power[3]);
    end
    if (i_stage[8]) begin
      input_x_r <= 16'(input_sum_r >> 7);
    end
  end

  assign input_full = (fill_r == W_FILL'(FILL));
  assign input_pow  = 16'(input_acc_r >> AVG_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      input_acc_r <= '0;
      fill_r      <= '0;
    end else if (i_count_input) begin
      input_acc_r <= input_acc_r + W_ACC'(input_x_r)
                   - (input_full ? W_ACC'(input_acc_r >> AVG_SHIFT) : W_ACC'(0));
      if (!input_full) begin
        fill_r <= fill_r + W_FILL'(1);
      end
    end
  end

  always_comb begin
    if (!input_full || input_pow >= GEAR_HIGH) begin
      gear_now = 2'd0;
    end else if (input_pow >= GEAR_LOW) begin
      gear_now = 2'd1;
    end else begin
      gear_now = 2'd2;
    end
  end

  // ---------------------------------------------------------------------------
  // Power averages and switch state
  // ---------------------------------------------------------------------------
  // An accumulator of 2^4 times the average needs no saturation, because
  // A + x - A/16 stays below 2^20 for every x below 2^16.
  logic [W_ACC-1:0]       signal_acc_r  [NPOL];
  logic [W_ACC-1:0]       error_acc_r   [NPOL];
  logic [ NPOL-1:0][15:0] signal_pow;
  logic [ NPOL-1:0][15:0] error_pow;
  logic [W_AGE-1:0]       age_r;
  logic [W_AGE-1:0]       age_nxt;
  logic [     15:0]       cma_words_r;
  logic [     15:0]       cma_words_nxt;
  logic                   met_r;
  logic                   error_low;
  logic                   switch_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      for (int p = 0; p < NPOL; p++) begin
        signal_acc_r[p] <= '0;
        error_acc_r[p]  <= '0;
      end
    end else if (i_kept_power) begin
      for (int p = 0; p < NPOL; p++) begin
        signal_acc_r[p] <= signal_acc_r[p] + W_ACC'(signal_x_r[p])
                         - W_ACC'(signal_acc_r[p] >> AVG_SHIFT);
        error_acc_r[p]  <= error_acc_r[p] + W_ACC'(error_x_r[p])
                         - W_ACC'(error_acc_r[p] >> AVG_SHIFT);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      signal_pow[p] = 16'(signal_acc_r[p] >> AVG_SHIFT);
      error_pow[p]  = 16'(error_acc_r[p] >> AVG_SHIFT);
    end
    age_nxt       = (age_r == W_AGE'(AGE_FULL)) ? age_r : age_r + W_AGE'(1);
    cma_words_nxt = cma_words_r;
    if (state_r == SWITCH_CMA && i_update && cma_words_r != 16'hFFFF) begin
      cma_words_nxt = cma_words_r + 16'd1;
    end
    // An output well below the 16-QAM mean power has every radius near the
    // inner rings, so its error power is low even while it is still mixed.
    // The signal power must therefore reach 3/4 of the middle radius R1. The
    // separation level is not taken, because it does not see intersymbol
    // interference or crosstalk at another lag, and RDE started on such an
    // output can settle at a low power.
    error_low  = (age_nxt == W_AGE'(AGE_FULL)) && (signal_pow[0] >= power_floor_r)
              && (signal_pow[1] >= power_floor_r)
              && (error_pow[0] < i_switch_err) && (error_pow[1] < i_switch_err);
    switch_now = (state_r == SWITCH_CMA) && (error_low || cma_words_nxt >= i_switch_words);
    state_nxt = state_r;
    if (i_start) begin
      state_nxt = SWITCH_CMA;
    end else if (i_kept && switch_now) begin
      state_nxt = SWITCH_RDE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SWITCH_CMA;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      age_r       <= '0;
      cma_words_r <= '0;
      met_r       <= 1'b0;
    end else begin
      met_r <= i_kept && switch_now;
      if (i_kept) begin
        age_r       <= age_nxt;
        cma_words_r <= cma_words_nxt;
      end
    end
  end

  assign o_gear       = gear_now;
  assign o_rde        = (state_r == SWITCH_RDE);
  assign o_rde_nxt    = (state_nxt == SWITCH_RDE);
  assign o_met        = met_r;
  assign o_signal_pow = signal_pow;
  assign o_error_pow  = error_pow;

  logic unused_input;
  assign unused_input = ^{i_stage[NSTAGE-1:9], i_stage[6:0]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(met_r && $past(met_r)));

  // Input average: the fill count stops at FILL, and the accumulator stays
  // within 16 words of the largest word power
  a_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= W_FILL'(FILL));

  a_input_acc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) input_acc_r <= (W_ACC'(FILL) << 15));

  // The step gear is zero until the first average is complete
  a_gear_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !input_full |-> gear_now == 2'd0);

  a_gear_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gear_now <= 2'd2);

  // A switch on the error power needs both outputs at the power floor
  a_switch_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_kept && switch_now && (cma_words_nxt < i_switch_words)
    |-> (signal_pow[0] >= power_floor_r) && (signal_pow[1] >= power_floor_r));
`endif

endmodule
