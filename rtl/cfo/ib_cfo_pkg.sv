// =============================================================================
// ib_cfo_pkg.sv : frequency estimator widths and types
// =============================================================================

package ib_cfo_pkg;

  import ib_pkg::*;

  // ---------------------------------------------------------------------------
  // Estimator word lengths
  // ---------------------------------------------------------------------------
  localparam int CFO_PAIRS = S / 2;
  localparam int W_Z = 14;  // differential product
  localparam int W_W = 16;  // its square
  localparam int W_Q = 20;  // its fourth power
  localparam int SHIFT_POWER = 10;  // dropped after the square and the fourth power
  localparam int SHIFT_PRODUCT = 2 * LOG2_SYM_UNIT - 6;  // z at 64 per squared grid unit
  localparam int W_WORD_SUM = W_Q + 8;
  localparam int W_ACC = 42;  // interval sum per polarization
  localparam int W_VECTOR = W_ACC + 1;

  // ---------------------------------------------------------------------------
  // Intervals and loop
  // ---------------------------------------------------------------------------
  localparam int AVG_FLOOR = 5;  // the CORDIC needs 32 words per interval
  localparam int LOAD_PAIRS = 6144;  // pairs of both polarizations in the shortest interval

  function automatic int avg_minimum();
    int avg;
    avg = AVG_FLOOR;
    while ((S << avg) < LOAD_PAIRS) begin
      avg++;
    end
    return avg;
  endfunction

  localparam int AVG_MIN = avg_minimum();
  localparam int W_AVG = 4;
  localparam int W_INDEX = 15;  // word in interval, up to 2^15 words
  localparam int W_FREQ = W_PHASE;

  // ---------------------------------------------------------------------------
  // Guard on the gain-1 load
  // ---------------------------------------------------------------------------
  // The estimates of the two polarizations are compared modulo the estimator
  // range of 1/4 turn per symbol. The limit is 53 GHz / sqrt(pairs of one
  // polarization), three standard deviations of their difference at 16 dB.
  localparam int W_GAP = W_FREQ - 2;
  localparam int GUARD_WAIT = 8;  // refused update words before the fallback
  localparam int W_GUARD = 4;
  localparam longint GUARD_SCALE = 64'd3884941084808;  // floor(2^42 * 53 / 60)
  localparam int GUARD_FRAC = 20;  // fraction bits of the square root

  typedef logic [15:0][W_GAP-2:0] guard_table_t;

  function automatic longint guard_isqrt(longint value);
    longint rest;
    longint root;
    longint probe;
    rest  = value;
    root  = 0;
    probe = 64'd1 <<< 62;
    while (probe > rest) begin
      probe = probe >>> 2;
    end
    while (probe != 0) begin
      if (rest >= root + probe) begin
        rest = rest - root - probe;
        root = (root >>> 1) + probe;
      end else begin
        root = root >>> 1;
      end
      probe = probe >>> 2;
    end
    return root;
  endfunction

  function automatic guard_table_t guard_table();
    guard_table_t table_out;
    int           avg;
    for (int a = 0; a < 16; a++) begin
      avg = (a < AVG_MIN) ? AVG_MIN : a;
      table_out[a] = (W_GAP - 1)
          '(GUARD_SCALE / guard_isqrt(longint'(CFO_PAIRS) <<< (avg + GUARD_FRAC)));
    end
    return table_out;
  endfunction

  localparam guard_table_t GUARD_LIMIT = guard_table();

  // ---------------------------------------------------------------------------
  // Phase-search term and NCO limit
  // ---------------------------------------------------------------------------
  localparam int W_FINE_SHIFT = 4;
  localparam int W_FINE_SCALE = 18;  // round(2^21 / S) at S = 28
  localparam int W_FLIGHT = 7;  // words between the unit input and the phase report
  localparam int BLANK_EXTRA = 2;  // load word and the word sharing its window
  localparam int FREQ_LIMIT = 1 << 29;  // 1/8 turn per symbol, the estimator range

  // ---------------------------------------------------------------------------
  // Gear and keep decision
  // ---------------------------------------------------------------------------
  localparam int W_GEAR = 16;  // gear updates since the load, below 2^15
  localparam int KEEP_SEGMENTS = 64;  // segment differences of one polarization per block
  localparam int KEEP_LIMIT = 96;  // mean departure and advance, 1/2048 turn
  localparam int KEEP_CLIP = 511;
  localparam int W_KEEP_SUM = 22;

  // ---------------------------------------------------------------------------
  // CORDIC
  // ---------------------------------------------------------------------------
  localparam int CORDIC_ITER = 15;
  localparam int CORDIC_NORM = 16;  // bit length of the larger part after normalization
  localparam int CORDIC_GUARD = 3;
  localparam int W_CORDIC = 22;
  localparam int W_ANGLE = 24;  // turns, wraps modulo one turn

  typedef struct packed {
    logic signed [W_Q-1:0] im;
    logic signed [W_Q-1:0] re;
  } fourth_t;

  typedef struct packed {
    logic signed [W_ACC-1:0] im;
    logic signed [W_ACC-1:0] re;
  } acc_t;

  typedef struct packed {
    logic signed [W_VECTOR-1:0] im;
    logic signed [W_VECTOR-1:0] re;
  } vector_t;

  typedef enum logic [1:0] {
    LOOP_HOLD  = 2'd0,
    LOOP_LOAD  = 2'd1,
    LOOP_TRACK = 2'd2
  } loop_mode_e;

endpackage
