// =============================================================================
// ib_cpr_derotate.sv : derotation of one symbol by its estimate
// =============================================================================

module ib_cpr_derotate
  import ib_pkg::*;
  import ib_cpr_pkg::*;
(
  input logic i_clk,

  // Stage loads: phasor select, products
  input logic [1:0] i_load,

  input csym_t  i_data,
  input index_t i_index,
  input quad_t  i_quadrant,
  input logic   i_bypass,
  input derot_t i_bypass_phasor,

  output csym_t       o_data,
  output logic  [1:0] o_clip
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int LOAD_SELECT = 0;
  localparam int LOAD_PRODUCT = 1;
  localparam int W_SHIFT = W_PRODUCT - DEROT_FRAC;

  localparam logic signed [W_PRODUCT-1:0] HALF = W_PRODUCT'(1) <<< (DEROT_FRAC - 1);
  localparam logic signed [W_SYM-1:0] SYM_MAX = {1'b0, {(W_SYM - 1) {1'b1}}};
  localparam logic signed [W_SYM-1:0] SYM_MIN = {1'b1, {(W_SYM - 1) {1'b0}}};

  typedef logic signed [W_PRODUCT-1:0] product_t;
  typedef logic signed [W_SHIFT-1:0] shift_t;

  // ---------------------------------------------------------------------------
  // Phasor select
  // ---------------------------------------------------------------------------
  derot_t base;
  derot_t turned;
  derot_t phasor_r;
  csym_t  data_r;

  always_comb begin
    base.cos = W_DEROT'(ib_cpr_table_pkg::DEROT_FINE_COS[i_index]);
    base.sin = W_DEROT'(ib_cpr_table_pkg::DEROT_FINE_SIN[i_index]);
    case (i_quadrant)
      2'd1: begin
        turned.cos = -base.sin;
        turned.sin = base.cos;
      end
      2'd2: begin
        turned.cos = -base.cos;
        turned.sin = -base.sin;
      end
      2'd3: begin
        turned.cos = base.sin;
        turned.sin = -base.cos;
      end
      default: begin
        turned = base;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (i_load[LOAD_SELECT]) begin
      phasor_r <= i_bypass ? i_bypass_phasor : turned;
      data_r   <= i_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  product_t product_rc_r;
  product_t product_is_r;
  product_t product_ic_r;
  product_t product_rs_r;

  always_ff @(posedge i_clk) begin
    if (i_load[LOAD_PRODUCT]) begin
      product_rc_r <= W_PRODUCT'(data_r.re) * W_PRODUCT'(phasor_r.cos);
      product_is_r <= W_PRODUCT'(data_r.im) * W_PRODUCT'(phasor_r.sin);
      product_ic_r <= W_PRODUCT'(data_r.im) * W_PRODUCT'(phasor_r.cos);
      product_rs_r <= W_PRODUCT'(data_r.re) * W_PRODUCT'(phasor_r.sin);
    end
  end

  // ---------------------------------------------------------------------------
  // Sum with rounding offset
  // ---------------------------------------------------------------------------
  product_t sum_re;
  product_t sum_im;

  assign sum_re = product_rc_r + product_is_r + HALF;
  assign sum_im = product_ic_r - product_rs_r + HALF;

  // ---------------------------------------------------------------------------
  // Shift and saturate
  // ---------------------------------------------------------------------------
  shift_t shift_re;
  shift_t shift_im;
  logic   over_re;
  logic   over_im;
  logic   under_re;
  logic   under_im;
  csym_t  result;

  assign shift_re = shift_t'(sum_re >>> DEROT_FRAC);
  assign shift_im = shift_t'(sum_im >>> DEROT_FRAC);

  assign over_re  = shift_re > shift_t'(SYM_MAX);
  assign over_im  = shift_im > shift_t'(SYM_MAX);
  assign under_re = shift_re < shift_t'(SYM_MIN);
  assign under_im = shift_im < shift_t'(SYM_MIN);

  always_comb begin
    result.re = over_re ? SYM_MAX : under_re ? SYM_MIN : shift_re[W_SYM-1:0];
    result.im = over_im ? SYM_MAX : under_im ? SYM_MIN : shift_im[W_SYM-1:0];
  end

  // The unit registers the result, so that the border of the polarization
  // lies in front of a flip-flop of the unit and not behind one of its own.
  assign o_data = result;
  assign o_clip = {over_im | under_im, over_re | under_re};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The symbol is turned by the phasor whose metric won only if both share a unit
  if (DEROT_FRAC != TEST_FRAC) begin : g_unit_check
    $error("derotation and test phasors must share their unit");
  end

  // A phasor never exceeds one in magnitude per component
  a_phasor_range :
  assert property (@(posedge i_clk) i_load[LOAD_PRODUCT] && !$isunknown(
      phasor_r
  ) |-> phasor_r.cos <= W_DEROT'(1 << DEROT_FRAC) && phasor_r.cos >= -W_DEROT'(1 << DEROT_FRAC) &&
      phasor_r.sin <= W_DEROT'(1 << DEROT_FRAC) && phasor_r.sin >= -W_DEROT'(1 << DEROT_FRAC));
`endif

endmodule
