// =============================================================================
// ib_tr_pkg.sv : timing recovery constants and lane geometry
// =============================================================================

package ib_tr_pkg;

  import ib_pkg::*;
  import ib_tr_coef_pkg::*;

  // ---------------------------------------------------------------------------
  // Interpolator
  // ---------------------------------------------------------------------------
  localparam int TAPS = COEF_TAPS;
  localparam int HALF = TAPS / 2;
  localparam int ORDER = COEF_ORDER;
  localparam int MU_BITS = 8;
  localparam int DELAY = HALF + 1;
  localparam int FRAC_V = 3;  // fractional bits of v(p) and a(p)
  localparam int W_PRE = WE + 1;  // pre-added pair
  localparam int W_COEF = 10;
  localparam int OUT_SHIFT = FRAC_V + WE - W_INTERP;  // a(0) to the interpolant LSB
  localparam int W_HALFSUM = W_PRE + W_COEF + 2;
  localparam int W_V = 17;

  // ---------------------------------------------------------------------------
  // NCO
  // ---------------------------------------------------------------------------
  localparam int LANES = S + 2;
  localparam int W_LANE = $clog2(LANES + 1);
  localparam int W_FRAC = 32;
  localparam int W_INT = $clog2(LANES * 2 + P + 2) + 1;  // signed integer part of r(i)
  localparam int W_POS = W_INT + W_FRAC;
  localparam int W_PERIOD = 32;
  localparam int W_CLIP = 4;  // clipped components of one symbol

  localparam longint PERIOD_MIN = ((longint'(P) << 28) + longint'(LANES) - 1) / longint'(LANES);
  localparam longint PERIOD_MAX = (longint'(P) << 28) / (longint'(S) - 2);
  localparam longint MU_HALF_LSB = longint'(1) << (W_FRAC - MU_BITS - 1);

  // Lowest window index a lane can hold
  function automatic int lane_low(int lane);
    return int'((longint'(lane) * PERIOD_MIN * 16) >>> W_FRAC);
  endfunction

  // Window index of basepoint 0 of a lane's selection
  function automatic int lane_offset(int lane);
    return P - lane_low(lane);
  endfunction

  // Highest window index of the later interpolant of a lane holding a symbol
  function automatic int lane_high(int lane);
    longint reach;
    reach = ((longint'(2 * lane + 3) * PERIOD_MAX * 16) >>> 1) + MU_HALF_LSB;
    return (int'(reach >>> W_FRAC) < P) ? int'(reach >>> W_FRAC) : P;
  endfunction

  // Basepoints a lane can select from
  function automatic int range_max();
    int r;
    r = 0;
    for (int i = 0; i < LANES; i++) begin
      if (lane_high(i) - lane_low(i) + 1 > r) r = lane_high(i) - lane_low(i) + 1;
    end
    return r;
  endfunction

  localparam int RANGE = range_max();
  localparam int W_SEL = $clog2(RANGE);
  localparam int WINDOW = RANGE + TAPS - 1;

  // History index of window element k of a lane, or -1 outside the history
  function automatic int window_index(int lane, int k);
    int h;
    h = lane_low(lane) - (HALF - 1) + k + P - DELAY;
    return (h >= 0 && h < 2 * P) ? h : -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Arithmetic bounds
  // ---------------------------------------------------------------------------
  function automatic longint coef_abs_sum(logic [1:0] p);
    longint total;
    total = 0;
    for (int j = 0; j < HALF; j++) begin
      total += (COEF[p][j] < 0) ? -longint'(COEF[p][j]) : longint'(COEF[p][j]);
    end
    return total;
  endfunction

  // Largest |v(p)| and |a(p)|, to size the channel at elaboration
  function automatic longint value_bound();
    longint v     [ORDER+1];
    longint a;
    longint worst;
    for (int p = 0; p <= ORDER; p++) begin
      v[p] = ((coef_abs_sum(2'(p)) << WE) >> (COEF_FRAC - FRAC_V)) + 1;
    end
    a     = v[ORDER];
    worst = a;
    for (int p = ORDER - 1; p >= 0; p--) begin
      a = ((a << (MU_BITS - 1)) >> MU_BITS) + 1 + v[p];
      if (a > worst) worst = a;
      if (v[p] > worst) worst = v[p];
    end
    return worst;
  endfunction

  // ---------------------------------------------------------------------------
  // Gearbox
  // ---------------------------------------------------------------------------
  localparam int BACKLOG = S + 3;
  localparam int QUEUE = BACKLOG + S;
  localparam int W_FILL = $clog2(QUEUE + 1);

  typedef struct packed {
    side_t                    side;
    logic [W_CLIP-1:0]        clip;
    cinterp_t [NPOL-1:0][1:0] data;
  } tr_sym_t;

  // ---------------------------------------------------------------------------
  // Detector
  // ---------------------------------------------------------------------------
  localparam int W_BIN = 10;
  localparam int W_PROD = 2 * WD + 1;
  localparam int TED_TERMS = NPOL * N;
  localparam int TED_LEVELS = $clog2(TED_TERMS);
  localparam int TED_STAGES = (TED_LEVELS + 2) / 3;
  localparam int W_ZSUM = W_PROD + TED_LEVELS;
  localparam int TONE_BITS = 13;
  localparam int W_EXP = 6;
  localparam int LAT_TED = 4 + TED_STAGES;

  // ---------------------------------------------------------------------------
  // Tone angle
  // ---------------------------------------------------------------------------
  localparam int W_ANGLE = 16;  // turns, Q0.16
  localparam int ANGLE_ITER = 13;
  localparam int ANGLE_GROUP = 3;  // rotations per stage after the first
  localparam int L_ANGLE = 5;
  localparam int W_XY = TONE_BITS + 9;
  localparam int W_TURN = 20;  // angle accumulator, Q0.20 turns

  // ---------------------------------------------------------------------------
  // Timing loop
  // ---------------------------------------------------------------------------
  localparam int TONE_DEPTH = 16;
  localparam int W_TONE_PTR = $clog2(TONE_DEPTH);
  localparam int LOOP_DELAY = 9;
  localparam int W_U = 17;  // NCO position in 2^-16 sample
  localparam int W_ERR = 16;  // phase error, turns in Q0.16
  localparam int W_GAIN = 16;
  localparam int W_SCALED = 32;  // scaled error, 2^-36 sample per symbol
  localparam int W_INTEG = 30;
  localparam int W_FILTER = W_SCALED + 2;
  localparam int W_LIMIT = 36;
  localparam int W_DELTA = 26;  // loop offset of the period, Q4.28
  localparam int W_SHIFT_GAIN = 4;
  localparam int DELTA_FRAC = 8;  // filter bits below the period LSB
  localparam longint INTEG_MAX = longint'(1) << 28;
  localparam longint LOOP_GAIN = ((longint'(1) << 24) / (7 * longint'(S)) + 1) >> 1;
  localparam int ERR_OFFSET = -8080;

  typedef struct packed {
    logic                      empty;
    logic signed [W_ANGLE-1:0] angle;
  } tone_entry_t;

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------
  localparam int LANE_STAGES = 7;  // stages 2 to 8
  localparam int SAT_GROUP = 16;
  localparam int LATENCY = 1 + LANE_STAGES + 1 + 2;

endpackage
