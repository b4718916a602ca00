// =============================================================================
// ib_fe_pkg.sv : front-end formats, loop constants and tables
// =============================================================================

package ib_fe_pkg;

  import ib_pkg::*;

  // ---------------------------------------------------------------------------
  // Sample formats
  // ---------------------------------------------------------------------------
  // Samples between the DC and gain stages are integers in units of 2^-F_Y
  // ADC LSB.
  localparam int F_Y = 4;
  localparam int W_Y = 11;  // after DC removal
  localparam int W_V = 13;  // after orthogonalization
  localparam int W_RHO = 16;  // rho as applied, Q2.14
  localparam int F_RHO = 14;
  localparam int W_GAIN = 16;  // gain as applied, Q4.12, unsigned
  localparam int W_GPROD = W_V + W_GAIN + 1;
  localparam int OUT_SHIFT = 22 - WD;
  localparam int W_ROUNDED = W_GPROD - OUT_SHIFT + 1;

  // Clipped components per lane and per word
  localparam int W_LANE_COUNT = $clog2(P + 1);
  localparam int W_WORD_COUNT = $clog2(NLANE * P + 1);

  // ---------------------------------------------------------------------------
  // Loop state
  // ---------------------------------------------------------------------------
  // DC Q6.26 and rho Q2.30 signed, gain Q4.28 unsigned kept in 33 signed bits
  localparam int W_STATE = 32;
  localparam int W_GAIN_STATE = W_STATE + 1;
  localparam int DC_SUB_SHIFT = 22;  // DC state to units of 2^-F_Y

  // ---------------------------------------------------------------------------
  // Statistics widths, for P up to 256
  // ---------------------------------------------------------------------------
  localparam int P_MAX = 256;
  localparam int W_SX = W_ADC + 8;
  localparam int W_YS = W_Y - 1;  // y rounded to 2 fraction bits
  localparam int W_VS = W_V - 1;
  localparam int W_PIQ = 18;  // magnitude at most 2^16
  localparam int W_SIQ = W_PIQ + 8;
  localparam int W_PVV = 21;  // at most 768^2
  localparam int W_SVV = W_PVV + 8;
  localparam int W_MEAN = 40;
  localparam int W_RC = 13;
  localparam int W_RSQ = 16;

  // ---------------------------------------------------------------------------
  // Loop delays and first words, in valid words
  // ---------------------------------------------------------------------------
  localparam int L_DC = 5;
  localparam int L_IQ = 9;
  localparam int L_AGC = 9;
  localparam int START_DC = 0;
  localparam int START_IQ = START_DC + L_DC;
  localparam int START_AGC = START_IQ + L_IQ;

  // Power smoothing ahead of the gain estimate, step 2^-POWER_SHIFT
  localparam int POWER_SHIFT = 3;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // 2^30 / P rounded half up, for the word mean
  localparam longint MEAN_RECIP = ((64'sd1 <<< 31) + longint'(P)) / longint'(2 * P);

  function automatic longint isqrt(longint value);
    longint low;
    longint high;
    longint middle;
    low  = 0;
    high = 64'sd1 <<< 32;
    while (high - low > 1) begin
      middle = (low + high) / 2;
      if (middle * middle <= value) low = middle;
      else high = middle;
    end
    return low;
  endfunction

  // Reciprocal of the mantissa 1 + (i + 0.5) / 128, scaled by 2^13
  function automatic logic [127:0][W_RC-1:0] recip_table();
    logic [127:0][W_RC-1:0] table_value;
    for (int i = 0; i < 128; i++) begin
      table_value[i] = W_RC'((64'sd1 <<< 21) / (2 * i + 257));
    end
    return table_value;
  endfunction

  // sqrt(P) over the square root of the mantissa (i + 0.5) / 64, scaled by 2^12
  function automatic logic [255:0][W_RSQ-1:0] rsqrt_table();
    logic [255:0][W_RSQ-1:0] table_value;
    for (int i = 0; i < 256; i++) begin
      if (i < 64) table_value[i] = '0;
      else table_value[i] = W_RSQ'(isqrt(((64'sd1 <<< 31) * P) / (2 * i + 1)));
    end
    return table_value;
  endfunction

  localparam logic [127:0][W_RC-1:0] RECIP_TABLE = recip_table();
  localparam logic [255:0][W_RSQ-1:0] RSQRT_TABLE = rsqrt_table();

endpackage
