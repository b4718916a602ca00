// =============================================================================
// ib_cpr_metric.sv : distance of one symbol at its test phases
// =============================================================================

module ib_cpr_metric
  import ib_pkg::*;
  import ib_cpr_pkg::*;
#(
  parameter int NPH = 16
) (
  input logic i_clk,

  // Stage loads: products, rotate, distance, metric
  input logic [3:0] i_load,

  // Symbol and test phasors as they stand on the next clock
  input  csym_t           i_data_nxt,
  input  test_t [NPH-1:0] i_phasor_nxt,
  output met_t  [NPH-1:0] o_metric
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int LOAD_PRODUCT = 0;
  localparam int LOAD_ROTATE = 1;
  localparam int LOAD_DISTANCE = 2;
  localparam int LOAD_METRIC = 3;
  localparam int W_MAG = W_ROT;

  localparam logic signed [W_TURN-1:0] HALF = W_TURN'(1) <<< (ROT_SHIFT - 1);

  typedef logic signed [W_TEST_PRODUCT-1:0] product_t;
  typedef logic signed [W_TURN-1:0] turn_t;
  typedef logic signed [W_ROT-1:0] rot_t;
  typedef logic [W_DIST-1:0] dist_t;

  // Distance of one component to the nearest level, scaled and clipped
  function automatic dist_t distance(rot_t value);
    logic [W_MAG-1:0] magnitude;
    logic [W_MAG-1:0] error;
    logic [W_MAG-1:0] scaled;
    magnitude = value[W_ROT-1] ? W_MAG'(-value) : W_MAG'(value);
    if (magnitude < W_MAG'(2 * LEVEL)) begin
      error = (magnitude < W_MAG'(LEVEL)) ? W_MAG'(LEVEL) - magnitude : magnitude - W_MAG'(LEVEL);
    end else begin
      error = (magnitude < W_MAG'(3 * LEVEL)) ? W_MAG'(3 * LEVEL) - magnitude
                                              : magnitude - W_MAG'(3 * LEVEL);
    end
    scaled = error >> DIST_SHIFT;
    return (scaled > W_MAG'(DIST_MAX)) ? dist_t'(DIST_MAX) : scaled[W_DIST-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Operand copy
  // ---------------------------------------------------------------------------
  // The lane keeps its own copy of the symbol and phasors, loaded on the same
  // clock as the registers of the parent. A symbol register then drives one
  // register input in each lane instead of the multipliers of several lanes,
  // and the whole period is left to the products.
  csym_t           data_r;
  test_t [NPH-1:0] phasor_r;

  always_ff @(posedge i_clk) begin
    data_r   <= i_data_nxt;
    phasor_r <= i_phasor_nxt;
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  product_t [NPH-1:0] product_rc_r;
  product_t [NPH-1:0] product_is_r;
  product_t [NPH-1:0] product_ic_r;
  product_t [NPH-1:0] product_rs_r;

  always_ff @(posedge i_clk) begin
    if (i_load[LOAD_PRODUCT]) begin
      for (int p = 0; p < NPH; p++) begin
        product_rc_r[p] <= W_TEST_PRODUCT'(data_r.re) * W_TEST_PRODUCT'(phasor_r[p].cos);
        product_is_r[p] <= W_TEST_PRODUCT'(data_r.im) * W_TEST_PRODUCT'(phasor_r[p].sin);
        product_ic_r[p] <= W_TEST_PRODUCT'(data_r.im) * W_TEST_PRODUCT'(phasor_r[p].cos);
        product_rs_r[p] <= W_TEST_PRODUCT'(data_r.re) * W_TEST_PRODUCT'(phasor_r[p].sin);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rotation by each test phase
  // ---------------------------------------------------------------------------
  turn_t [NPH-1:0] turn_re_r;
  turn_t [NPH-1:0] turn_im_r;

  always_ff @(posedge i_clk) begin
    if (i_load[LOAD_ROTATE]) begin
      for (int p = 0; p < NPH; p++) begin
        turn_re_r[p] <= W_TURN'(product_rc_r[p]) + W_TURN'(product_is_r[p]) + HALF;
        turn_im_r[p] <= W_TURN'(product_ic_r[p]) - W_TURN'(product_rs_r[p]) + HALF;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Distance per component
  // ---------------------------------------------------------------------------
  dist_t [NPH-1:0] dist_re_r;
  dist_t [NPH-1:0] dist_im_r;

  always_ff @(posedge i_clk) begin
    if (i_load[LOAD_DISTANCE]) begin
      for (int p = 0; p < NPH; p++) begin
        dist_re_r[p] <= distance(rot_t'(turn_re_r[p] >>> ROT_SHIFT));
        dist_im_r[p] <= distance(rot_t'(turn_im_r[p] >>> ROT_SHIFT));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Squared distance
  // ---------------------------------------------------------------------------
  met_t [NPH-1:0] metric_r;

  always_ff @(posedge i_clk) begin
    if (i_load[LOAD_METRIC]) begin
      for (int p = 0; p < NPH; p++) begin
        metric_r[p] <= met_t'(dist_re_r[p]) * met_t'(dist_re_r[p])
                     + met_t'(dist_im_r[p]) * met_t'(dist_im_r[p]);
      end
    end
  end

  assign o_metric = metric_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  if (MET_SHIFT < 0 || (1 << LOG2_SYM_UNIT) != SYM_UNIT) begin : g_unit_check
    $error("symbol unit must be a power of two of at least 64");
  end

  if (DIST_SHIFT < 0 || (1 << $clog2(LEVEL)) != LEVEL) begin : g_shift_check
    $error("distance wider than the grid unit after the metric shift");
  end

  if (W_MET < 2 * W_DIST + 1) begin : g_width_check
    $error("metric width too small for two squared distances");
  end

  // The rotated value never reaches the top of its range
  for (genvar p = 0; p < NPH; p++) begin : g_range
    a_rotate_range :
    assert property (@(posedge i_clk) i_load[LOAD_DISTANCE] && !$isunknown(
        turn_re_r[p]
    ) |-> (turn_re_r[p] >>> ROT_SHIFT) < W_TURN'(1 <<< (W_ROT - 2)) &&
        (turn_re_r[p] >>> ROT_SHIFT) > -W_TURN'(1 <<< (W_ROT - 2)));
  end
`endif

endmodule
