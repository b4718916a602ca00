// =============================================================================
// ib_cfo_lane.sv : phasor lookup and derotation of one symbol
// =============================================================================

module ib_cfo_lane
  import ib_pkg::*;
  import ib_cfo_table_pkg::*;
(
  input logic i_clk,

  // Stage loads, one per pipeline register
  input logic i_load_index,
  input logic i_load_phasor,
  input logic i_load_product,
  input logic i_load_result,

  input logic  [W_PHASE-1:0] i_phase,
  input csym_t [   NPOL-1:0] i_data,

  output csym_t [NPOL-1:0]      o_data,
  output logic  [NPOL-1:0][1:0] o_clip
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int W_INDEX = CFO_SINE_ADDR + 2;  // quadrant and address
  localparam int QUARTER = 1 << CFO_SINE_ADDR;
  localparam int W_PHASOR = CFO_SINE_W + 1;
  localparam int W_PROD = W_SYM + W_PHASOR - 1;  // phasor parts within 2^SHIFT
  localparam int W_SUM = W_PROD + 1;
  localparam int SHIFT = CFO_SINE_W - 1;
  localparam int W_SHIFT = W_SUM - SHIFT;

  localparam logic signed [W_SUM-1:0] HALF = W_SUM'(1) <<< (SHIFT - 1);
  localparam logic signed [W_SYM-1:0] SYM_MAX = {1'b0, {(W_SYM - 1) {1'b1}}};
  localparam logic signed [W_SYM-1:0] SYM_MIN = {1'b1, {(W_SYM - 1) {1'b0}}};

  typedef logic signed [W_PHASOR-1:0] phasor_t;
  typedef logic signed [W_PROD-1:0] prod_t;

  // ---------------------------------------------------------------------------
  // Table index, phase rounded to the table grid
  // ---------------------------------------------------------------------------
  // The phase arrives late from the lane multiple of the frequency, so it is
  // registered as it stands, with the bit below the grid, and the rounding
  // carry is added in the table stage. The phase register loads on every
  // clock to keep a load select off that path. It holds the phase of the
  // index load when the phasor stage reads it, because the phasor load
  // follows the index load by exactly one clock.
  logic  [  W_INDEX:0] grid_r;
  logic  [W_INDEX-1:0] index;
  csym_t [   NPOL-1:0] index_data_r;

  always_ff @(posedge i_clk) begin
    grid_r <= i_phase[W_PHASE-1-:W_INDEX+1];
  end

  always_ff @(posedge i_clk) begin
    if (i_load_index) begin
      index_data_r <= i_data;
    end
  end

  assign index = grid_r[W_INDEX:1] + W_INDEX'(grid_r[0]);

  // Phase bits below the rounding bit
  logic unused_phase;
  assign unused_phase = ^i_phase[W_PHASE-W_INDEX-2:0];

  // ---------------------------------------------------------------------------
  // Quarter-wave table
  // ---------------------------------------------------------------------------
  logic    [            1:0] quadrant;
  logic    [CFO_SINE_ADDR:0] address;
  logic    [CFO_SINE_ADDR:0] address_mirror;
  phasor_t                   sine_low;
  phasor_t                   sine_high;
  phasor_t                   cos_nxt;
  phasor_t                   sin_nxt;
  phasor_t                   cos_r;
  phasor_t                   sin_r;
  csym_t   [       NPOL-1:0] phasor_data_r;

  assign quadrant       = index[W_INDEX-1-:2];
  assign address        = {1'b0, index[CFO_SINE_ADDR-1:0]};
  assign address_mirror = (CFO_SINE_ADDR + 1)'(QUARTER) - address;
  assign sine_low       = W_PHASOR'(CFO_SINE_QW[address]);
  assign sine_high      = W_PHASOR'(CFO_SINE_QW[address_mirror]);

  always_comb begin
    case (quadrant)
      2'd0: begin
        cos_nxt = sine_high;
        sin_nxt = sine_low;
      end
      2'd1: begin
        cos_nxt = -sine_low;
        sin_nxt = sine_high;
      end
      2'd2: begin
        cos_nxt = -sine_high;
        sin_nxt = -sine_low;
      end
      default: begin
        cos_nxt = sine_low;
        sin_nxt = -sine_high;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (i_load_phasor) begin
      cos_r         <= cos_nxt;
      sin_r         <= sin_nxt;
      phasor_data_r <= index_data_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Products of x and exp(-j phase)
  // ---------------------------------------------------------------------------
  prod_t [NPOL-1:0] re_cos_r;
  prod_t [NPOL-1:0] im_sin_r;
  prod_t [NPOL-1:0] im_cos_r;
  prod_t [NPOL-1:0] re_sin_r;

  always_ff @(posedge i_clk) begin
    if (i_load_product) begin
      for (int p = 0; p < NPOL; p++) begin
        re_cos_r[p] <= W_PROD'(phasor_data_r[p].re) * W_PROD'(cos_r);
        im_sin_r[p] <= W_PROD'(phasor_data_r[p].im) * W_PROD'(sin_r);
        im_cos_r[p] <= W_PROD'(phasor_data_r[p].im) * W_PROD'(cos_r);
        re_sin_r[p] <= W_PROD'(phasor_data_r[p].re) * W_PROD'(sin_r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Round, shift and saturate
  // ---------------------------------------------------------------------------
  // The rounded phasor reaches 1.0103 in magnitude, so a symbol near full
  // scale can leave the range after its rotation and is clipped here.
  logic signed [  W_SUM-1:0]            sum    [2*NPOL];
  logic signed [W_SHIFT-1:0]            shifted[2*NPOL];
  logic        [ 2*NPOL-1:0]            over;
  logic        [ 2*NPOL-1:0]            under;
  logic        [ 2*NPOL-1:0][W_SYM-1:0] result;

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      sum[2*p]   = W_SUM'(re_cos_r[p]) + W_SUM'(im_sin_r[p]) + HALF;
      sum[2*p+1] = W_SUM'(im_cos_r[p]) - W_SUM'(re_sin_r[p]) + HALF;
    end
    for (int o = 0; o < 2 * NPOL; o++) begin
      shifted[o] = W_SHIFT'(sum[o] >>> SHIFT);
      over[o]    = shifted[o] > W_SHIFT'(SYM_MAX);
      under[o]   = shifted[o] < W_SHIFT'(SYM_MIN);
      result[o]  = over[o] ? SYM_MAX : under[o] ? SYM_MIN : shifted[o][W_SYM-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load_result) begin
      for (int p = 0; p < NPOL; p++) begin
        o_data[p].re <= result[2*p];
        o_data[p].im <= result[2*p+1];
        o_clip[p]    <= {over[2*p+1] | under[2*p+1], over[2*p] | under[2*p]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  if (W_INDEX >= W_PHASE || SHIFT < 1) begin : g_table_check
    $error("sine table does not fit the phase word");
  end

  a_phasor_range :
  assert property (@(posedge i_clk)
    i_load_phasor |-> (cos_nxt <= phasor_t'(1 <<< SHIFT)) && (cos_nxt >= -phasor_t'(1 <<< SHIFT))
                   && (sin_nxt <= phasor_t'(1 <<< SHIFT)) && (sin_nxt >= -phasor_t'(1 <<< SHIFT)));
`endif

endmodule
