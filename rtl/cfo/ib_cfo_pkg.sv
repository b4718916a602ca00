// =============================================================================
// ib_cfo_pkg.sv : frequency estimator widths and types
// =============================================================================

package ib_cfo_pkg;

  import ib_pkg::*;

  // ---------------------------------------------------------------------------
  // Estimator word lengths
  // ---------------------------------------------------------------------------
  localparam int CFO_PAIRS   = S / 2;
  localparam int W_Z         = 14;    // differential product
  localparam int W_W         = 16;    // its square
  localparam int W_Q         = 20;    // its fourth power
  localparam int SHIFT_POWER = 10;    // dropped after every product
  localparam int W_WORD_SUM  = W_Q + 8;
  localparam int W_ACC       = 42;    // interval sum per polarization
  localparam int W_VECTOR    = W_ACC + 1;

  // ---------------------------------------------------------------------------
  // Intervals and loop
  // ---------------------------------------------------------------------------
  localparam int AVG_MIN     = 5;     // the CORDIC needs 32 words per interval
  localparam int W_AVG       = 4;
  localparam int W_INDEX     = 15;    // word in interval, up to 2^15 words
  localparam int W_FREQ      = W_PHASE;

  // ---------------------------------------------------------------------------
  // CORDIC
  // ---------------------------------------------------------------------------
  localparam int CORDIC_ITER  = 15;
  localparam int CORDIC_NORM  = 16;   // bit length of the larger part after normalization
  localparam int CORDIC_GUARD = 3;
  localparam int W_CORDIC     = 22;
  localparam int W_ANGLE      = 24;   // turns, wraps modulo one turn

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
