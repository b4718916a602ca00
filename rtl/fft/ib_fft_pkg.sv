// =============================================================================
// ib_fft_pkg.sv : FFT pipeline depths, rotation kinds, twiddle lookup
// =============================================================================

package ib_fft_pkg;

  // ---------------------------------------------------------------------------
  // Pipeline depths in clocks
  // ---------------------------------------------------------------------------
  localparam int LAT_DFT7 = 4;
  localparam int LAT_R4 = 3;
  localparam int LAT_COUNT = 2;

  // Lanes per sum of clipped components
  localparam int LANE_CLIPS_R4 = 8;
  localparam int LANE_CLIPS_DFT7 = 14;
  localparam int W_LANE_COUNT = 4;

  function automatic int fft_latency(int n7, int m);
    return ((n7 > 1) ? LAT_DFT7 : 0) + LAT_R4 * m + LAT_COUNT;
  endfunction

  // ---------------------------------------------------------------------------
  // Rotation after a butterfly output
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ROT_UNITY   = 2'd0,  // twiddle 1
    ROT_QUARTER = 2'd1,  // twiddle -j forward, +j inverse
    ROT_TABLE   = 2'd2   // table twiddle
  } rot_kind_e;

  // Butterfly variants of a stage
  typedef enum logic [1:0] {
    LANE_UNITY   = 2'd0,  // every twiddle 1
    LANE_QUARTER = 2'd1,  // output 2 rotated by a quarter turn
    LANE_TABLE   = 2'd2   // outputs 1 to 3 from the table
  } lane_kind_e;

  localparam int TW_QUARTER = 64;

  // Table index of output r of butterfly j in a block of span points
  function automatic int tw_index(int span, int j, int r);
    return (r * j * ib_const_pkg::TW_GRID) / span;
  endfunction

  function automatic lane_kind_e lane_kind(int span, int j);
    if (j == 0) return LANE_UNITY;
    if (tw_index(span, j, 2) == TW_QUARTER) return LANE_QUARTER;
    return LANE_TABLE;
  endfunction

  function automatic rot_kind_e rot_kind(lane_kind_e kind, int r);
    if (r == 0 || kind == LANE_UNITY) return ROT_UNITY;
    if (kind == LANE_QUARTER && r == 2) return ROT_QUARTER;
    return ROT_TABLE;
  endfunction

  // Twiddle {im, re} at table index e, conjugated for the inverse
  function automatic logic [2*ib_pkg::WT_MAX-1:0] twiddle_value(int wt, int e, bit inverse);
    logic signed [ib_pkg::WT_MAX-1:0] re;
    logic signed [ib_pkg::WT_MAX-1:0] im;
    re = ib_pkg::WT_MAX'(ib_const_pkg::TW_COS[wt-ib_const_pkg::TW_WT_MIN][e%ib_const_pkg::TW_GRID]);
    im = ib_pkg::WT_MAX'(ib_const_pkg::TW_SIN[wt-ib_const_pkg::TW_WT_MIN][e%ib_const_pkg::TW_GRID]);
    if (!inverse) im = -im;
    return {im, re};
  endfunction

  // DFT-7 constant of index m, 1 to 3
  function automatic int dft7_cos(int wt, int m);
    return ib_const_pkg::DFT7_COS[wt-ib_const_pkg::TW_WT_MIN][m%4];
  endfunction

  function automatic int dft7_sin(int wt, int m);
    return ib_const_pkg::DFT7_SIN[wt-ib_const_pkg::TW_WT_MIN][m%4];
  endfunction

endpackage
