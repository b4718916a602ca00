// =============================================================================
// ib_tr_angle.sv : clock tone angle by vectoring CORDIC
// =============================================================================

module ib_tr_angle
  import ib_pkg::*;
  import ib_tr_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Tone as shown by the detector
  input logic                        i_valid,
  input logic signed [TONE_BITS-1:0] i_re,
  input logic signed [TONE_BITS-1:0] i_im,

  // Last rotations, left unregistered for the tone queue to write
  output logic                      o_valid,
  output logic signed [W_ANGLE-1:0] o_angle,
  output logic                      o_empty
);

  // ---------------------------------------------------------------------------
  // Types and constants
  // ---------------------------------------------------------------------------
  typedef logic signed [W_XY-1:0] xy_t;
  typedef logic [W_TURN-1:0] turn_t;

  localparam int NREG = L_ANGLE - 1;
  localparam int XY_SHIFT = W_XY - TONE_BITS - 2;

  if (1 + ANGLE_GROUP * NREG != ANGLE_ITER) begin : g_iter_check
    $error("rotation count does not match the angle stages");
  end

  // atan(2^-i) in turns, Q0.20
  localparam turn_t ATAN[ANGLE_ITER] = '{
      20'd131072,
      20'd77376,
      20'd40884,
      20'd20753,
      20'd10417,
      20'd5213,
      20'd2607,
      20'd1304,
      20'd652,
      20'd326,
      20'd163,
      20'd81,
      20'd41
  };

  // Half an output LSB, so the final truncation rounds
  localparam turn_t HALF_TURN = turn_t'(1) << (W_TURN - 1);
  localparam turn_t ROUND_TURN = turn_t'(1) << (W_TURN - W_ANGLE - 1);

  typedef struct packed {
    logic  valid;
    logic  empty;
    xy_t   x;
    xy_t   y;
    turn_t z;
  } vector_t;

  // Angles are modulo one turn, so z wraps by design
  function automatic vector_t rotate(vector_t v, int i);
    vector_t r;
    r = v;
    if (!v.y[W_XY-1]) begin
      r.x = v.x + (v.y >>> i);
      r.y = v.y - (v.x >>> i);
      r.z = v.z + ATAN[i];
    end else begin
      r.x = v.x - (v.y >>> i);
      r.y = v.y + (v.x >>> i);
      r.z = v.z - ATAN[i];
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Left half plane folded, first rotation
  // ---------------------------------------------------------------------------
  vector_t start;
  vector_t first;

  always_comb begin
    start.valid = i_valid;
    start.empty = (i_re == '0) && (i_im == '0);
    if (i_re < 0) begin
      start.x = -(xy_t'(i_re) <<< XY_SHIFT);
      start.y = -(xy_t'(i_im) <<< XY_SHIFT);
      start.z = HALF_TURN + ROUND_TURN;
    end else begin
      start.x = xy_t'(i_re) <<< XY_SHIFT;
      start.y = xy_t'(i_im) <<< XY_SHIFT;
      start.z = ROUND_TURN;
    end
    first = rotate(start, 0);
  end

  // ---------------------------------------------------------------------------
  // Rotation stages
  // ---------------------------------------------------------------------------
  vector_t stage_r [NREG];
  vector_t stage_in[NREG];
  vector_t last;

  always_comb begin
    stage_in[0] = first;
    for (int k = 1; k < NREG; k++) begin
      stage_in[k] = stage_r[k-1];
      for (int j = 0; j < ANGLE_GROUP; j++) begin
        stage_in[k] = rotate(stage_in[k], 1 + ANGLE_GROUP * (k - 1) + j);
      end
    end
    last = stage_r[NREG-1];
    for (int j = 0; j < ANGLE_GROUP; j++) begin
      last = rotate(last, 1 + ANGLE_GROUP * (NREG - 1) + j);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NREG; k++) begin
      if (!i_rst_n) begin
        stage_r[k].valid <= 1'b0;
      end else begin
        stage_r[k].valid <= stage_in[k].valid;
      end
      if (stage_in[k].valid) begin
        stage_r[k].empty <= stage_in[k].empty;
        stage_r[k].x     <= stage_in[k].x;
        stage_r[k].y     <= stage_in[k].y;
        stage_r[k].z     <= stage_in[k].z;
      end
    end
  end

  assign o_valid = i_rst_n && last.valid;
  assign o_angle = last.z[W_TURN-1-:W_ANGLE];
  assign o_empty = last.empty;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The folded vector lies in the right half plane
  a_folded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !first.x[W_XY-1]);

  // Magnitude growth stays inside the vector width
  a_growth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_r[NREG-1].valid |-> !stage_r[NREG-1].x[W_XY-1] && !$isunknown(
      stage_r[NREG-1].z
  ));

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_angle, o_empty}
  ));
`endif

endmodule
