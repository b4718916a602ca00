// =============================================================================
// ib_cdest_phasor.sv : quadratic-phase phasors, natural bin order
// =============================================================================

module ib_cdest_phasor
  import ib_pkg::*;
  import ib_cdest_pkg::*;
  import ib_cdest_table_pkg::*;
(
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic                     i_go,
  input  logic signed [W_DISP-1:0] i_disp,
  output logic                     o_valid,
  output gen_row_t    [       3:0] o_rows
);

  localparam int STEPS = N / FILL;
  localparam int HALF = N / (2 * FILL);
  localparam int W_STEP = $clog2(STEPS + 1);

  typedef logic signed [W_TURN-1:0] phase_t;

  // ---------------------------------------------------------------------------
  // Recursion state
  // ---------------------------------------------------------------------------
  logic                run_r;
  logic   [W_STEP-1:0] step_count_r;
  phase_t              curv_r;
  phase_t              base_r;
  phase_t              slope_r;
  logic                backward;
  phase_t              curv_product;

  assign curv_product = phase_t'(PHASE_STEP) * phase_t'(i_disp);
  assign backward     = (step_count_r >= W_STEP'(HALF));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r        <= 1'b0;
      step_count_r <= '0;
    end else if (i_go) begin
      run_r        <= 1'b1;
      step_count_r <= '0;
    end else if (run_r) begin
      run_r        <= (step_count_r != W_STEP'(STEPS - 1));
      step_count_r <= step_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_go) begin
      curv_r  <= curv_product;
      base_r  <= '0;
      slope_r <= '0;
    end else if (run_r) begin
      if (backward) begin
        base_r  <= base_r - (slope_r <<< LOG2_FILL) + (curv_r <<< (2 * LOG2_FILL));
        slope_r <= slope_r - (curv_r <<< (LOG2_FILL + 1));
      end else begin
        base_r  <= base_r + (slope_r <<< LOG2_FILL) + (curv_r <<< (2 * LOG2_FILL));
        slope_r <= slope_r + (curv_r <<< (LOG2_FILL + 1));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane terms
  // ---------------------------------------------------------------------------
  logic              term_valid_r;
  logic              term_backward_r;
  phase_t            term_base_r;
  phase_t [FILL-1:0] term_slope_r;
  phase_t [FILL-1:0] term_curv_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_valid_r <= 1'b0;
    end else begin
      term_valid_r <= run_r;
    end
  end

  always_ff @(posedge i_clk) begin
    term_backward_r <= backward;
    term_base_r     <= base_r;
    for (int i = 0; i < FILL; i++) begin
      term_slope_r[i] <= phase_t'(slope_r * i);
      term_curv_r[i]  <= phase_t'(curv_r * (i * i));
    end
  end

  // ---------------------------------------------------------------------------
  // Lane phase and table index
  // ---------------------------------------------------------------------------
  logic                           index_valid_r;
  logic   [FILL-1:0][W_INDEX-1:0] index_r;
  phase_t [FILL-1:0]              lane_phase;

  always_comb begin
    for (int i = 0; i < FILL; i++) begin
      phase_t delay;
      phase_t half_step;
      delay = '0;
      delay[W_TURN-1-:2] = 2'(i);
      half_step = '0;
      half_step[W_TURN-W_INDEX-1] = 1'b1;
      lane_phase[i] = term_base_r + term_curv_r[i]
                    + (term_backward_r ? -term_slope_r[i] : term_slope_r[i])
                    - delay + half_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_valid_r <= 1'b0;
    end else begin
      index_valid_r <= term_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < FILL; i++) begin
      index_r[i] <= lane_phase[i][W_TURN-1-:W_INDEX];
    end
  end

  // ---------------------------------------------------------------------------
  // Quarter-wave lookup
  // ---------------------------------------------------------------------------
  localparam int QUARTER = 1 << (W_INDEX - 2);

  logic                 out_valid_r;
  gen_word_t [FILL-1:0] word_r;
  gen_word_t [FILL-1:0] word_nxt;

  always_comb begin
    for (int i = 0; i < FILL; i++) begin
      logic        [        1:0] quadrant;
      logic        [W_INDEX-3:0] offset;
      logic signed [  W_GEN-1:0] near;
      logic signed [  W_GEN-1:0] far;
      quadrant = index_r[i][W_INDEX-1-:2];
      offset   = index_r[i][W_INDEX-3:0];
      near     = W_GEN'(PHASE_COS[int'(offset)]);
      far      = W_GEN'(PHASE_COS[QUARTER-int'(offset)]);
      unique case (quadrant)
        2'd0: begin
          word_nxt[i].re = near;
          word_nxt[i].im = far;
        end
        2'd1: begin
          word_nxt[i].re = -far;
          word_nxt[i].im = near;
        end
        2'd2: begin
          word_nxt[i].re = -near;
          word_nxt[i].im = -far;
        end
        default: begin
          word_nxt[i].re = far;
          word_nxt[i].im = -near;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= index_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    word_r <= word_nxt;
  end

  assign o_valid = out_valid_r;

  always_comb begin
    for (int i = 0; i < FILL; i++) o_rows[i/ROW][i%ROW] = word_r[i];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (N % (2 * FILL) == 0)
    else $fatal(1, "half spectrum of %0d bins is not a whole number of fill steps", N);
  end

  a_go_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go |-> !run_r);
`endif

endmodule
