// =============================================================================
// ib_cfo_cordic.sv : vectoring CORDIC, one iteration per clock
// =============================================================================

module ib_cfo_cordic
  import ib_cfo_pkg::*;
  import ib_cfo_table_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input logic    i_start,
  input vector_t i_vector,

  output logic                      o_done,
  output logic signed [W_ANGLE-1:0] o_angle
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int W_NORM = CORDIC_NORM + 2;
  localparam int W_SHIFT = $clog2(W_VECTOR + 1) + 1;
  localparam int W_COUNT = $clog2(CORDIC_ITER);

  localparam logic signed [W_ANGLE-1:0] HALF_TURN = {1'b1, {(W_ANGLE - 1) {1'b0}}};

  typedef logic signed [W_VECTOR-1:0] part_t;
  typedef logic [W_VECTOR-1:0] magnitude_t;
  typedef logic signed [W_NORM-1:0] norm_t;
  typedef logic signed [W_CORDIC-1:0] rotor_t;
  typedef logic signed [W_ANGLE-1:0] angle_t;

  if (CFO_ATAN_W != W_ANGLE || $size(CFO_ATAN) < CORDIC_ITER) begin : g_table_check
    $error("CORDIC angle table does not match the angle word");
  end

  // ---------------------------------------------------------------------------
  // Bit length
  // ---------------------------------------------------------------------------
  // The bit length of max(|re|, |im|) is that of the OR of both magnitudes,
  // so no compare is needed.
  magnitude_t                magnitude;
  logic        [W_SHIFT-1:0] bit_length;
  logic                      length_valid_r;
  vector_t                   length_vector_r;
  logic                      zero_r;
  logic signed [W_SHIFT-1:0] shift_r;

  always_comb begin
    magnitude  = magnitude_t'(i_vector.re[W_VECTOR-1] ? -i_vector.re : i_vector.re)
               | magnitude_t'(i_vector.im[W_VECTOR-1] ? -i_vector.im : i_vector.im);
    bit_length = '0;
    for (int b = 0; b < W_VECTOR; b++) begin
      if (magnitude[b]) begin
        bit_length = W_SHIFT'(b + 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      length_valid_r <= 1'b0;
    end else begin
      length_valid_r <= i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      length_vector_r <= i_vector;
      zero_r          <= (magnitude == '0);
      shift_r         <= $signed(bit_length) - W_SHIFT'(CORDIC_NORM);
    end
  end

  // ---------------------------------------------------------------------------
  // Normalization and fold
  // ---------------------------------------------------------------------------
  part_t  shifted_re;
  part_t  shifted_im;
  norm_t  norm_re;
  norm_t  norm_im;
  logic   fold;
  rotor_t start_x;
  rotor_t start_y;
  angle_t start_angle;

  always_comb begin
    if (shift_r > 0) begin
      shifted_re = length_vector_r.re >>> shift_r;
      shifted_im = length_vector_r.im >>> shift_r;
    end else begin
      shifted_re = length_vector_r.re <<< (-shift_r);
      shifted_im = length_vector_r.im <<< (-shift_r);
    end
    norm_re     = shifted_re[W_NORM-1:0];
    norm_im     = shifted_im[W_NORM-1:0];
    fold        = norm_re[W_NORM-1];
    start_x     = (fold ? -rotor_t'(norm_re) : rotor_t'(norm_re)) <<< CORDIC_GUARD;
    start_y     = (fold ? -rotor_t'(norm_im) : rotor_t'(norm_im)) <<< CORDIC_GUARD;
    start_angle = fold ? HALF_TURN : '0;
  end

  // The bits above the normalized word repeat its sign
  logic unused_high;
  assign unused_high = ^{shifted_re[W_VECTOR-1:W_NORM], shifted_im[W_VECTOR-1:W_NORM]};

  // ---------------------------------------------------------------------------
  // Iterations
  // ---------------------------------------------------------------------------
  logic                 busy_r;
  logic   [W_COUNT-1:0] count_r;
  logic                 zero_iter_r;
  rotor_t               x_r;
  rotor_t               y_r;
  angle_t               angle_r;
  rotor_t               x_shift;
  rotor_t               y_shift;
  angle_t               step;
  logic                 last;

  assign x_shift = x_r >>> count_r;
  assign y_shift = y_r >>> count_r;
  assign step    = (count_r < W_COUNT'(CORDIC_ITER)) ? angle_t'(CFO_ATAN[count_r]) : '0;
  assign last    = busy_r && (count_r == W_COUNT'(CORDIC_ITER - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      count_r <= '0;
    end else if (length_valid_r) begin
      busy_r  <= 1'b1;
      count_r <= '0;
    end else if (busy_r) begin
      busy_r  <= !last;
      count_r <= last ? '0 : count_r + 1'b1;
    end
  end

  // The angle wraps modulo one turn by design.
  always_ff @(posedge i_clk) begin
    if (length_valid_r) begin
      x_r         <= start_x;
      y_r         <= start_y;
      angle_r     <= start_angle;
      zero_iter_r <= zero_r;
    end else if (busy_r) begin
      if (!y_r[W_CORDIC-1]) begin
        x_r     <= x_r + y_shift;
        y_r     <= y_r - x_shift;
        angle_r <= angle_r + step;
      end else begin
        x_r     <= x_r - y_shift;
        y_r     <= y_r + x_shift;
        angle_r <= angle_r - step;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= last;
    end
  end

  assign o_done  = done_r;
  assign o_angle = zero_iter_r ? '0 : angle_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A new vector never arrives while the iterations run
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) length_valid_r |-> !busy_r);

  // The normalized larger part lies from 2^15 to 2^16
  a_norm_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    length_valid_r && !zero_r |-> (start_x >= 0)
      && (start_x <= (rotor_t'(1) <<< (CORDIC_NORM + CORDIC_GUARD)))
      && ((start_x >= (rotor_t'(1) <<< (CORDIC_NORM + CORDIC_GUARD - 1)))
       || (start_y >= (rotor_t'(1) <<< (CORDIC_NORM + CORDIC_GUARD - 1)))
       || (start_y <= -(rotor_t'(1) <<< (CORDIC_NORM + CORDIC_GUARD - 1)))));

  a_norm_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    length_valid_r |-> (shifted_re == part_t'(norm_re)) && (shifted_im == part_t'(norm_im)));

  // x grows from a positive start and would turn negative on a wrap
  a_rotor_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> (x_r >= 0));

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
`endif

endmodule
