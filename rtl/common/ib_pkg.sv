// =============================================================================
// ib_pkg.sv : build parameters, widths, index maps and helpers
// =============================================================================

`ifndef IB_N
`define IB_N 448
`endif
`ifndef IB_WD
`define IB_WD 11
`endif
`ifndef IB_WT
`define IB_WT 9
`endif
`ifndef IB_WF
`define IB_WF 6
`endif
`ifndef IB_EQ_TAPS
`define IB_EQ_TAPS 15
`endif

package ib_pkg;

  // ---------------------------------------------------------------------------
  // Build parameters
  // ---------------------------------------------------------------------------
  localparam int N = `IB_N;
  localparam int WD = `IB_WD;
  localparam int WT = `IB_WT;
  localparam int WF = `IB_WF;
  localparam int EQ_TAPS = `IB_EQ_TAPS;

  // Ranges accepted at elaboration
  localparam int WD_MIN = 9;
  localparam int WD_MAX = 14;
  localparam int WT_MIN = 6;
  localparam int WT_MAX = 12;
  localparam int WF_MIN = 4;
  localparam int WF_MAX = 8;
  localparam int EQ_TAPS_MIN = 7;
  localparam int EQ_TAPS_MAX = 21;

  // ---------------------------------------------------------------------------
  // Derived sizes
  // ---------------------------------------------------------------------------
  localparam int N7 = (N % 7 == 0) ? 7 : 1;
  localparam int N2 = N / N7;
  localparam int M = $clog2(N2) / 2;
  localparam int P = N / 2;
  localparam int S = 7 * P / 8;
  localparam int NPOL = 2;
  localparam int NLANE = 4;
  localparam int LOG2N = $clog2(N);

  // Longest linear response of the overlap-save filter
  localparam int CD_TAPS_MAX = N - P + 1;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int W_ADC = 6;
  localparam int WE = 10;  // CDC output, per real part
  localparam int W_INTERP = 8;  // interpolant and equalizer input, per real part
  localparam int W_TAP = 16;  // equalizer tap, per real part
  localparam int W_TAP_OP = 10;  // equalizer filter operand, per real part
  localparam int W_SYM = 10;  // symbol after equalizer, CFO and CPR, per real part
  localparam int W_LLR = 6;
  localparam int LOG2_SYM_UNIT = 6;
  localparam int SYM_UNIT = 1 << LOG2_SYM_UNIT;  // 16-QAM levels at +-1, +-3 units
  localparam int SYM_POWER_SHIFT = 2 * LOG2_SYM_UNIT - 8;  // squared symbol to Q8.8 units
  localparam int W_PHASE = 32;  // NCO phase, turns in Q0.32
  localparam int W_SATWORD = 16;  // saturated components counted in one word
  localparam int W_STAT = 32;  // saturating statistics counters
  localparam int W_EPOCH = 1;

  // ---------------------------------------------------------------------------
  // LLR scale
  // ---------------------------------------------------------------------------
  // DM_SCALE and the SNR scale keep the register format. The LLR multiply
  // takes the scale rounded to LLR_OP_FRAC fraction bits.
  localparam int W_LLR_SCALE = 16;  // unsigned Q4.12
  localparam int LLR_SCALE_FRAC = 12;
  localparam int LLR_OP_FRAC = 3;
  localparam int W_LLR_OP = W_LLR_SCALE - LLR_SCALE_FRAC + LLR_OP_FRAC;

  // ---------------------------------------------------------------------------
  // Blind phase search and symbol path constants
  // ---------------------------------------------------------------------------
  localparam int BPS_COARSE = 16;
  localparam int BPS_FINE = 8;
  localparam int BPS_WINDOW = 32;
  localparam int G_LMS = S / 7;
  localparam int G_COEF = 16;
  localparam int SKEW_MAX = 15;
  localparam int W_SKEW = 4;

  // Decision error and decided power of one symbol, squared symbol LSBs
  localparam int SYM_ERR_MAX = (1 << (W_SYM - 1)) - 3 * SYM_UNIT;
  localparam int W_SYM_ERR_POW = $clog2(2 * SYM_ERR_MAX * SYM_ERR_MAX + 1);
  localparam int W_SYM_SIG_POW = $clog2(18 * SYM_UNIT * SYM_UNIT + 1);
  localparam int W_SYM_CORR = $clog2(6 * (1 << (W_SYM - 1)) + 1);  // Re(y conj(d)) in grid units

  // ---------------------------------------------------------------------------
  // Dispersion range
  // ---------------------------------------------------------------------------
  // The group delay spread is 0.03766 samples per ps/nm at 60 GBd and 8/7
  // samples per symbol, 1550 nm, independent of N. The limit keeps the
  // truncation of the windowed response to N - P + 1 taps below 0.3 dB of
  // penalty; at N = 64 that needs a wider margin than at the larger sizes.
  localparam int CD_LIMIT_PSNM = (N == 64)  ? 600  :
                                 (N == 256) ? 3000 :
                                 (N == 448) ? 5300 : (N * 45) / 4;

  // ---------------------------------------------------------------------------
  // Latency budget in clocks at full duty
  // ---------------------------------------------------------------------------
  localparam int LAT_FE = 8;
  localparam int LAT_OSC = 2;
  localparam int LAT_FFT = 16;
  localparam int LAT_CMUL = 3;
  localparam int LAT_IFO = 3;
  localparam int LAT_TR = 14;
  localparam int LAT_EQ = 14;
  localparam int LAT_CFO = 10;
  localparam int LAT_CPR = 40;
  localparam int LAT_DEMAP = 5;
  localparam int LAT_CDC_LIMIT = 96;
  localparam int LAT_LLR_LIMIT = 320;

  // ---------------------------------------------------------------------------
  // Stream types
  // ---------------------------------------------------------------------------
  typedef logic signed [W_ADC-1:0] adc_t;

  // Complex words keep the real part in the low half
  typedef struct packed {
    logic signed [WD-1:0] im;
    logic signed [WD-1:0] re;
  } cd_t;

  typedef struct packed {
    logic signed [WE-1:0] im;
    logic signed [WE-1:0] re;
  } ce_t;

  // Interpolant, on the range of ce_t with the low WE - W_INTERP bits dropped
  typedef struct packed {
    logic signed [W_INTERP-1:0] im;
    logic signed [W_INTERP-1:0] re;
  } cinterp_t;

  typedef struct packed {
    logic signed [W_SYM-1:0] im;
    logic signed [W_SYM-1:0] re;
  } csym_t;

  // Equalizer filter operand, real part in index 0
  typedef logic [1:0][W_TAP_OP-1:0] tap_operand_t;

  typedef logic signed [W_LLR-1:0] llr_t;
  typedef logic signed [W_LLR:0] llr_quad_t;  // l0 + l2 or l0 - l2
  typedef logic [W_LLR_SCALE-1:0] llr_scale_t;
  typedef logic [W_LLR_OP-1:0] llr_op_t;

  // Block sideband, set by the commutator
  typedef struct packed {
    logic bank;   // coefficient bank tag
    logic epoch;  // configuration epoch
  } side_t;

  typedef logic [W_SATWORD-1:0] satword_t;

  // Saturation points, one statistics counter each
  typedef enum logic [3:0] {
    SAT_FE    = 4'd0,
    SAT_FFT   = 4'd1,
    SAT_CMUL  = 4'd2,
    SAT_IFFT  = 4'd3,
    SAT_IFO   = 4'd4,
    SAT_TR    = 4'd5,
    SAT_EQ    = 4'd6,
    SAT_CFO   = 4'd7,
    SAT_CPR   = 4'd8,
    SAT_DEMAP = 4'd9
  } sat_stage_e;
  localparam int NSAT = 10;

  typedef enum logic [1:0] {
    POL_X = 2'd0,
    POL_Y = 2'd1
  } pol_e;

  // ADC lane order inside the front end
  typedef enum logic [1:0] {
    LANE_XI = 2'd0,
    LANE_XQ = 2'd1,
    LANE_YI = 2'd2,
    LANE_YQ = 2'd3
  } lane_e;

  // ---------------------------------------------------------------------------
  // Elaboration check
  // ---------------------------------------------------------------------------
  function automatic bit build_ok();
    bit ok;
    ok = 1'b1;
    if (N7 * (1 << (2 * M)) != N) ok = 1'b0;
    if (M < 2) ok = 1'b0;
    if (2 * P != N) ok = 1'b0;
    if (8 * S != 7 * P) ok = 1'b0;
    if (WD < WD_MIN || WD > WD_MAX) ok = 1'b0;
    if (WT < WT_MIN || WT > WT_MAX) ok = 1'b0;
    if (WF < WF_MIN || WF > WF_MAX) ok = 1'b0;
    if (EQ_TAPS < EQ_TAPS_MIN || EQ_TAPS > EQ_TAPS_MAX || EQ_TAPS % 2 == 0) ok = 1'b0;
    if (W_SYM != LOG2_SYM_UNIT + 4 || SYM_POWER_SHIFT < 1) ok = 1'b0;
    if (W_INTERP > WE) ok = 1'b0;
    return ok;
  endfunction

  // Words of history for a span of symbols or samples
  function automatic int hist_words(int span, int word);
    return (span + word - 1) / word + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Index maps
  // ---------------------------------------------------------------------------
  // Multiplicative inverse of a modulo m, by search at elaboration only
  function automatic int mod_inverse(int a, int m);
    int r;
    r = 0;
    for (int i = 1; i < m; i++) begin
      if (((a * i) % m) == 1) r = i;
    end
    if (m == 1) r = 0;
    return r;
  endfunction

  // Time index held at FFT input port p (Good-Thomas input map).
  // Port p = n2 * N7 + n1 carries sample (N2 * n1 + N7 * n2) mod N.
  function automatic int pfa_in_index(int p, int n, int n7);
    int n2len;
    int i1;
    int i2;
    n2len = n / n7;
    i1    = p % n7;
    i2    = p / n7;
    return (n2len * i1 + n7 * i2) % n;
  endfunction

  // Port holding time index t at the FFT input (inverse of pfa_in_index)
  function automatic int pfa_in_port(int t, int n, int n7);
    int n2len;
    int i1;
    int i2;
    n2len = n / n7;
    i1    = (n7 == 1) ? 0 : ((t % n7) * mod_inverse(n2len % n7, n7)) % n7;
    i2    = (n7 == 1) ? t : ((t % n2len) * mod_inverse(n7 % n2len, n2len)) % n2len;
    return i2 * n7 + i1;
  endfunction

  // Base-4 digit reversal of k over m digits
  function automatic int digit_rev4(int k, int m);
    int r;
    int v;
    r = 0;
    v = k;
    for (int i = 0; i < m; i++) begin
      r = (r << 2) | (v & 3);
      v = v >> 2;
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // FFT scaling table
  // ---------------------------------------------------------------------------
  // Bits dropped after each FFT stage. Stage 0 is the DFT-7 (absent when
  // N7 = 1), stages 1 to M the radix-4 stages. The forward DFT-7 drops one
  // more bit than the inverse one, which keeps the forward output of a white
  // input below its input RMS. The round trip gain is N / 2^(2M+3), 0.875 at
  // N = 448 and 1 at the power-of-four sizes.
  function automatic int fft_drop(int n7, bit inverse, int stage);
    if (stage == 0) return (n7 == 1) ? 0 : (inverse ? 1 : 2);
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Rounding and saturation
  // ---------------------------------------------------------------------------
  typedef logic signed [63:0] wide_t;

  // Round half up, then arithmetic shift right by k
  function automatic wide_t round_shift(wide_t x, int k);
    if (k <= 0) return x;
    return (x + (wide_t'(1) <<< (k - 1))) >>> k;
  endfunction

  function automatic bit sat_hit(wide_t x, int w);
    wide_t hi;
    wide_t lo;
    hi = (wide_t'(1) <<< (w - 1)) - 1;
    lo = -(wide_t'(1) <<< (w - 1));
    return (x > hi) || (x < lo);
  endfunction

  // Clip to the two's complement range of w bits
  function automatic wide_t saturate(wide_t x, int w);
    wide_t hi;
    wide_t lo;
    hi = (wide_t'(1) <<< (w - 1)) - 1;
    lo = -(wide_t'(1) <<< (w - 1));
    if (x > hi) return hi;
    if (x < lo) return lo;
    return x;
  endfunction

endpackage
