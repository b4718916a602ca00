// =============================================================================
// ib_demap_snr_lane.sv : decision error, power and correlation of one symbol
// =============================================================================

module ib_demap_snr_lane
  import ib_pkg::*;
(
  input logic i_clk,

  // Stage loads, one per pipeline register
  input logic i_load_error,
  input logic i_load_power,

  input csym_t i_data,

  output logic [W_SYM_ERR_POW-1:0] o_err,
  output logic [W_SYM_SIG_POW-1:0] o_sig,
  output logic [   W_SYM_CORR-1:0] o_corr
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int W_ERR = W_SYM_ERR_POW;
  localparam int W_SIG = W_SYM_SIG_POW;
  localparam int W_ERROR = W_SYM + 1;
  localparam int W_CORR = W_SYM_CORR;
  localparam int W_MAG = W_SYM;

  localparam logic signed [W_SYM-1:0] TWO_UNITS = W_SYM'(2) <<< LOG2_SYM_UNIT;
  localparam logic signed [W_SYM-1:0] UNIT = W_SYM'(1) <<< LOG2_SYM_UNIT;
  localparam int INNER = SYM_UNIT * SYM_UNIT;
  localparam int OUTER = 9 * SYM_UNIT * SYM_UNIT;
  localparam int CORR_MAX = 6 * (1 << (W_SYM - 1));

  typedef logic signed [W_SYM-1:0] sym_t;
  typedef logic signed [W_ERROR-1:0] error_t;
  typedef logic signed [2*W_ERROR-1:0] square_t;
  typedef logic [W_MAG-1:0] mag_t;
  typedef logic [W_CORR-1:0] corr_t;

  // ---------------------------------------------------------------------------
  // Decisions
  // ---------------------------------------------------------------------------
  sym_t   [1:0] component;
  error_t [1:0] error;
  mag_t   [1:0] magnitude;
  logic   [1:0] outer;

  assign component[0] = i_data.re;
  assign component[1] = i_data.im;

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      sym_t level;
      if (component[d] >= TWO_UNITS) begin
        level = 3 * UNIT;
      end else if (!component[d][W_SYM-1]) begin
        level = UNIT;
      end else if (component[d] >= -TWO_UNITS) begin
        level = -UNIT;
      end else begin
        level = -3 * UNIT;
      end
      outer[d]     = (component[d] >= TWO_UNITS) || (component[d] < -TWO_UNITS);
      error[d]     = error_t'(component[d]) - error_t'(level);
      magnitude[d] = component[d][W_SYM-1] ? mag_t'(-component[d]) : mag_t'(component[d]);
    end
  end

  // ---------------------------------------------------------------------------
  // Powers and correlation
  // ---------------------------------------------------------------------------
  // The squares take a stage of their own because the symbol arrives late in
  // the first one. The correlation Re(y conj(d)) is kept in grid units, so
  // each component adds its magnitude, three times over at an outer level.
  error_t [1:0] error_r;
  mag_t   [1:0] magnitude_r;
  logic   [1:0] outer_r;
  corr_t  [1:0] term;

  always_ff @(posedge i_clk) begin
    if (i_load_error) begin
      error_r     <= error;
      magnitude_r <= magnitude;
      outer_r     <= outer;
    end
  end

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      term[d] = outer_r[d] ? (corr_t'(magnitude_r[d]) << 1) + corr_t'(magnitude_r[d]) : corr_t'(magnitude_r[d]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load_power) begin
      o_err <= W_ERR'(square_t'(error_r[0]) * square_t'(error_r[0]) + square_t'(error_r[1]) * square_t'(error_r[1]));
      o_sig <= W_SIG'(outer_r[0] ? OUTER : INNER) + W_SIG'(outer_r[1] ? OUTER : INNER);
      o_corr <= term[0] + term[1];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  if (W_SIG < $clog2(2 * OUTER + 1) || W_CORR < $clog2(CORR_MAX + 1)) begin : g_width_check
    $error("power word lengths too small");
  end

  // A decision error never exceeds the distance from the outer level to full scale
  a_error_range :
  assert property (@(posedge i_clk) i_load_error && !$isunknown(
      i_data
  ) |-> (error[0] <= error_t'(SYM_ERR_MAX)) && (error[0] >= -error_t'(SYM_ERR_MAX)) &&
      (error[1] <= error_t'(SYM_ERR_MAX)) && (error[1] >= -error_t'(SYM_ERR_MAX)));
`endif

endmodule
