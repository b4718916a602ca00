// =============================================================================
// ib_cdest_pkg.sv : coefficient generator constants and types
// =============================================================================

package ib_cdest_pkg;

  import ib_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int Q = 14;  // table and factor fraction bits
  localparam int W_GEN = 18;  // transform word, per real part
  localparam int W_FACTOR = 16;  // Q1.14 factor, per real part
  localparam int W_SUM = 21;  // butterfly output before the factor
  localparam int W_PROD = W_SUM + W_FACTOR;
  localparam int W_TURN = 36;  // turns, Q0.36
  localparam int W_INDEX = 11;  // table steps per turn, log2
  localparam int W_DISP = 16;

  localparam int ROW = 8;  // words per store row, butterflies per clock
  localparam int NROW = N / ROW;
  localparam int FILL = 4 * ROW;  // phasors per clock
  localparam int LOG2_FILL = $clog2(FILL);
  localparam int OUT_ROWS = G_COEF / ROW;  // rows per bank write clock
  localparam int RMAX = (N7 == 7) ? 7 : 4;  // largest radix
  localparam int NSTAGE = M + ((N7 == 7) ? 1 : 0);
  localparam int LAT_BFLY = 6;  // store read to store write
  localparam int W_COUNT = $clog2(NROW + LAT_BFLY + 1);
  localparam int W_STAGE = $clog2(2 * NSTAGE);

  // Dispersion scan
  localparam int SCAN_LANES = 16;  // candidates per group
  localparam int SCAN_BINS = 8;  // products per chunk
  localparam int SCAN_WINDOW = N / 8;
  localparam int SCAN_CHUNKS = SCAN_WINDOW / SCAN_BINS;
  localparam int SCAN_FIRST = 3 * N / 8;  // first bin of the window
  localparam int SCAN_OFFSET = N / 8;  // partner bin distance
  localparam int SCAN_SETUP = 5;
  localparam int SCAN_DRAIN = 16;
  localparam int W_SCAN_PROD = 16;
  localparam int SCAN_PROD_SHIFT = 2 * WD - 14;
  localparam int W_SCAN_EXACT = 2 * WD + 2;
  localparam int W_SCAN_TURN = 24;
  localparam int W_SCAN_INDEX = 8;
  localparam int W_SCAN_PHASOR = 10;  // Q1.8
  localparam int W_SCAN_TERM = W_SCAN_PROD + W_SCAN_PHASOR + 1;
  localparam int W_SCAN_CORR = 30;
  localparam int SCAN_CORR_SHIFT = 10;
  localparam int W_SCAN_ROUND = 20;
  localparam int W_SCORE = 40;
  localparam int W_CAND = 26;  // BASE + i x STEP before the clamp
  localparam int W_SCAN_COUNT = 9;  // candidate index and count
  localparam int W_SCAN_CHUNK = $clog2(SCAN_CHUNKS + 1);

  // Output scaling to WF bits, gain 8/7 when the seven-point stage is present
  localparam int OUT_TARGET = (1 << (WF - 1)) - 1;
  localparam int OUT_SHIFT = 28 - WF;
  localparam int OUT_NUM = (N7 == 7) ? 8 : 1;
  localparam int OUT_DEN = (N7 == 7) ? 7 : 1;
  localparam int OUT_GAIN = (2 * OUT_TARGET * (1 << (14 - WF)) * OUT_NUM + OUT_DEN) / (2 * OUT_DEN);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [W_GEN-1:0] im;
    logic signed [W_GEN-1:0] re;
  } gen_word_t;

  typedef gen_word_t [ROW-1:0] gen_row_t;

  typedef struct packed {
    logic signed [W_FACTOR-1:0] im;
    logic signed [W_FACTOR-1:0] re;
  } factor_t;

  // Store shift modes
  typedef enum logic [2:0] {
    SHIFT_HOLD   = 3'd0,
    SHIFT_CHAIN4 = 3'd1,
    SHIFT_SEG4   = 3'd2,
    SHIFT_CHAIN7 = 3'd3,
    SHIFT_SEG7   = 3'd4,
    SHIFT_OUT    = 3'd5
  } shift_e;

  typedef enum logic [2:0] {
    GEN_IDLE  = 3'd0,
    GEN_INIT  = 3'd1,
    GEN_FILL  = 3'd2,
    GEN_STAGE = 3'd3,
    GEN_WRITE = 3'd4,
    GEN_SWAP  = 3'd5
  } gen_state_e;

  typedef struct packed {
    logic signed [W_SCAN_PROD-1:0] im;
    logic signed [W_SCAN_PROD-1:0] re;
  } scan_prod_t;

  // Chunk flags, one set per chunk read
  typedef struct packed {
    logic valid;
    logic chunk_first;
    logic chunk_last;
    logic block_first;  // first block of the group
    logic block_last;   // last block of the group
  } scan_flags_t;

  typedef enum logic [2:0] {
    SCAN_IDLE  = 3'd0,
    SCAN_SET   = 3'd1,
    SCAN_RUN   = 3'd2,
    SCAN_FLUSH = 3'd3,
    SCAN_LOAD  = 3'd4
  } scan_state_e;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic signed [W_GEN-1:0] sat_gen(logic signed [W_PROD:0] x, int w);
    logic signed [W_PROD:0] hi;
    logic signed [W_PROD:0] lo;
    hi = (W_PROD + 1)'((1 << (w - 1)) - 1);
    lo = -(W_PROD + 1)'(1 << (w - 1));
    if (x > hi) return W_GEN'(hi);
    if (x < lo) return W_GEN'(lo);
    return W_GEN'(x);
  endfunction

endpackage
