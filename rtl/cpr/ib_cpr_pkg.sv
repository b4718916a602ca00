// =============================================================================
// ib_cpr_pkg.sv : phase search constants, types and stages
// =============================================================================

package ib_cpr_pkg;

  import ib_pkg::*;

  // ---------------------------------------------------------------------------
  // Symbol grid
  // ---------------------------------------------------------------------------
  // The metric works on the grid unit scaled to 64
  localparam int MET_SHIFT = LOG2_SYM_UNIT - 6;
  localparam int LEVEL = SYM_UNIT >> MET_SHIFT;

  // ---------------------------------------------------------------------------
  // Phases, in 1/2048 turn
  // ---------------------------------------------------------------------------
  localparam int W_PHASE_CPR = 11;
  localparam int W_RAW = 9;
  localparam int QUARTER = 1 << W_RAW;
  localparam int HALF_QUAD = QUARTER / 2;
  localparam int COARSE_STEP = 32;
  localparam int FINE_STEP = 10;
  localparam int FINE_OFFSET = -35;
  localparam int W_COARSE = $clog2(BPS_COARSE);
  localparam int W_FINE = $clog2(BPS_FINE);
  localparam int W_INDEX = W_COARSE + W_FINE;
  localparam int W_QUAD = 2;
  localparam int W_SLIP_THR = 8;
  localparam int W_CFG_PHASE = 16;

  // ---------------------------------------------------------------------------
  // Window and segments
  // ---------------------------------------------------------------------------
  localparam int HALF_WINDOW = BPS_WINDOW / 2;
  localparam int NSEG = (S + BPS_WINDOW - 1) / BPS_WINDOW;
  localparam int SEG = S / NSEG;
  localparam int SPAN = SEG + BPS_WINDOW - 1;
  localparam int TAIL = BPS_WINDOW - 1;
  localparam int COARSE_TAIL = BPS_WINDOW - 1 - SEG / 2;
  localparam int HIST_WORDS = hist_words(BPS_WINDOW, S);
  localparam int CENTRE_BASE = TAIL - HALF_WINDOW;

  // ---------------------------------------------------------------------------
  // Metric
  // ---------------------------------------------------------------------------
  localparam int W_TEST = 8;
  localparam int TEST_FRAC = W_TEST - 2;
  localparam int W_TEST_PRODUCT = W_SYM + W_TEST;
  localparam int W_TURN = W_TEST_PRODUCT + 1;
  localparam int ROT_SHIFT = TEST_FRAC + MET_SHIFT;
  localparam int W_ROT = W_TURN - ROT_SHIFT;
  localparam int W_DIST = 5;
  localparam int DIST_SHIFT = $clog2(LEVEL) - W_DIST;
  localparam int DIST_MAX = (1 << W_DIST) - 1;
  localparam int W_MET = 2 * W_DIST + 1;
  localparam int MET_ZERO = 2 * DIST_MAX * DIST_MAX;
  localparam int W_SUM = W_MET + $clog2(BPS_WINDOW);
  localparam int W_PREFIX = W_MET + $clog2(SPAN);
  localparam int TREE_GROUP = 8;

  // ---------------------------------------------------------------------------
  // Derotation
  // ---------------------------------------------------------------------------
  localparam int W_DEROT = 8;
  localparam int DEROT_FRAC = W_DEROT - 2;
  localparam int W_PRODUCT = W_SYM + W_DEROT + 1;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [W_TEST-1:0] sin;
    logic signed [W_TEST-1:0] cos;
  } test_t;

  typedef struct packed {
    logic signed [W_DEROT-1:0] sin;
    logic signed [W_DEROT-1:0] cos;
  } derot_t;

  typedef logic [W_MET-1:0] met_t;
  typedef logic [W_SUM-1:0] sum_t;
  typedef logic [W_COARSE-1:0] coarse_t;
  typedef logic [W_FINE-1:0] fine_t;
  typedef logic [W_INDEX-1:0] index_t;
  typedef logic [W_QUAD-1:0] quad_t;
  typedef logic [W_RAW-1:0] raw_t;
  typedef logic [W_PHASE_CPR-1:0] phase_t;

  // Unwrapped phase of the last centre of every segment, to the frequency loop
  typedef struct packed {
    logic                        valid;
    phase_t [NPOL-1:0][NSEG-1:0] phase;
  } cpr_phase_t;

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------
  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  localparam int MIN_PER_STAGE = 2;
  localparam int PREFIX_PER_STAGE = 2;
  localparam int SCAN_PER_STAGE = 4;

  localparam int CMIN_STAGES = ceil_div($clog2(BPS_COARSE), MIN_PER_STAGE);
  localparam int FMIN_STAGES = ceil_div($clog2(BPS_FINE), MIN_PER_STAGE);
  localparam int PREFIX_STAGES = ceil_div($clog2(SPAN), PREFIX_PER_STAGE);
  localparam int SCAN_STAGES = ceil_div($clog2(S), SCAN_PER_STAGE);

  // Stage holding a word, as an index into the valid pipeline
  localparam int ST_IN = 0;
  localparam int ST_CPROD = ST_IN + 1;
  localparam int ST_CROT = ST_CPROD + 1;
  localparam int ST_CDIST = ST_CROT + 1;
  localparam int ST_CMET = ST_CDIST + 1;
  localparam int ST_CTREE = ST_CMET + 1;
  localparam int ST_CSUM = ST_CTREE + 1;
  localparam int ST_CMIN = ST_CSUM + CMIN_STAGES;
  localparam int ST_FWIN = ST_CMIN + 1;
  localparam int ST_FPROD = ST_FWIN + 1;
  localparam int ST_FROT = ST_FPROD + 1;
  localparam int ST_FDIST = ST_FROT + 1;
  localparam int ST_FMET = ST_FDIST + 1;
  localparam int ST_PREFIX = ST_FMET + PREFIX_STAGES;
  localparam int ST_WIN = ST_PREFIX + 1;
  localparam int ST_FMIN = ST_WIN + FMIN_STAGES;
  localparam int ST_RAW = ST_FMIN + 1;
  localparam int ST_STEP = ST_RAW + 1;
  localparam int ST_SCAN = ST_STEP + SCAN_STAGES;
  localparam int ST_CARRY = ST_SCAN + 1;
  localparam int ST_SEL = ST_CARRY + 1;
  localparam int ST_MUL = ST_SEL + 1;
  localparam int ST_RES = ST_MUL + 1;
  localparam int ST_OUT = ST_RES + 1;
  localparam int LATENCY = ST_OUT + 1;

  // Stages owned by the unwrap: raw, step, scan, carry
  localparam int UNWRAP_LOADS = SCAN_STAGES + 3;

endpackage
