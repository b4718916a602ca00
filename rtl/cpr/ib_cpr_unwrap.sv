// =============================================================================
// ib_cpr_unwrap.sv : quadrant unwrap across lanes and words
// =============================================================================

module ib_cpr_unwrap
  import ib_pkg::*;
  import ib_cpr_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Stage loads: raw estimate, step, scan stages, carry
  input logic [UNWRAP_LOADS-1:0] i_load,

  input coarse_t [      NSEG-1:0] i_coarse,
  input fine_t   [         S-1:0] i_fine,
  input logic    [W_SLIP_THR-1:0] i_slip_thr,

  output index_t [S-1:0] o_index,
  output quad_t  [S-1:0] o_quadrant,
  output logic           o_slip
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int LOAD_RAW = 0;
  localparam int LOAD_STEP = 1;
  localparam int LOAD_SCAN = 2;
  localparam int LOAD_CARRY = UNWRAP_LOADS - 1;
  localparam int W_FINE_PH = W_RAW + 2;
  localparam int W_DIFF = W_RAW + 1;

  typedef logic signed [W_FINE_PH-1:0] fine_phase_t;
  typedef logic signed [W_DIFF-1:0] diff_t;

  // Quadrant steps as values modulo 4
  localparam quad_t STEP_UP = 2'd1;
  localparam quad_t STEP_DOWN = 2'd3;

  // ---------------------------------------------------------------------------
  // Raw estimate
  // ---------------------------------------------------------------------------
  // The fine phase can leave 0 to 511 by one quadrant at either end. The raw
  // estimate keeps it modulo 512, and the wrap quadrant tells the phasor
  // select which quadrant the table entry must be turned by to match.
  raw_t   [S-1:0] raw_r;
  quad_t  [S-1:0] wrap_r;
  index_t [S-1:0] index_raw_r;

  always_ff @(posedge i_clk) begin
    if (i_load[LOAD_RAW]) begin
      for (int s = 0; s < S; s++) begin
        fine_phase_t phase;
        phase = fine_phase_t'(COARSE_STEP) * fine_phase_t'(i_coarse[s/SEG])
              + fine_phase_t'(FINE_STEP) * fine_phase_t'(i_fine[s])
              + fine_phase_t'(FINE_OFFSET);
        raw_r[s] <= phase[W_RAW-1:0];
        wrap_r[s] <= (phase < 0) ? STEP_UP : (phase >= fine_phase_t'(QUARTER)) ? STEP_DOWN : '0;
        index_raw_r[s] <= {i_coarse[s/SEG], i_fine[s]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Quadrant step and slip candidate
  // ---------------------------------------------------------------------------
  raw_t           previous_r;
  quad_t  [S-1:0] step_r;
  quad_t  [S-1:0] wrap_step_r;
  index_t [S-1:0] index_step_r;
  logic           slip_step_r;
  logic   [S-1:0] slip_lane;
  quad_t  [S-1:0] step_nxt;

  always_comb begin
    for (int s = 0; s < S; s++) begin
      diff_t diff;
      diff_t magnitude;
      diff = diff_t'({1'b0, raw_r[s]}) - diff_t'({1'b0, (s == 0) ? previous_r : raw_r[(s+S-1)%S]});
      magnitude = (diff < 0) ? -diff : diff;
      step_nxt[s]  = (diff < -diff_t'(HALF_QUAD)) ? STEP_UP
                   : (diff > diff_t'(HALF_QUAD))  ? STEP_DOWN : '0;
      slip_lane[s] = (magnitude > diff_t'(HALF_QUAD))
                   && (magnitude <= diff_t'(HALF_QUAD) + diff_t'({1'b0, i_slip_thr}));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load[LOAD_STEP]) begin
      step_r       <= step_nxt;
      wrap_step_r  <= wrap_r;
      index_step_r <= index_raw_r;
      slip_step_r  <= |slip_lane;
    end
  end

  // Last raw estimate of the previous valid word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      previous_r <= '0;
    end else if (i_load[LOAD_STEP]) begin
      previous_r <= raw_r[S-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Prefix scan of the steps
  // ---------------------------------------------------------------------------
  quad_t  [          S-1:0]        local_count;
  quad_t  [SCAN_STAGES-1:0][S-1:0] wrap_scan_r;
  index_t [SCAN_STAGES-1:0][S-1:0] index_scan_r;
  logic   [SCAN_STAGES-1:0]        slip_scan_r;

  ib_cpr_scan #(
    .NELEM    (S),
    .WIDTH    (W_QUAD),
    .PER_STAGE(SCAN_PER_STAGE),
    .STAGES   (SCAN_STAGES)
  ) u_scan (
    .i_clk   (i_clk),
    .i_load  (i_load[LOAD_SCAN+:SCAN_STAGES]),
    .i_value (step_r),
    .o_prefix(local_count)
  );

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < SCAN_STAGES; d++) begin
      if (i_load[LOAD_SCAN+d]) begin
        wrap_scan_r[d]  <= (d == 0) ? wrap_step_r : wrap_scan_r[(d+SCAN_STAGES-1)%SCAN_STAGES];
        index_scan_r[d] <= (d == 0) ? index_step_r : index_scan_r[(d+SCAN_STAGES-1)%SCAN_STAGES];
        slip_scan_r[d]  <= (d == 0) ? slip_step_r : slip_scan_r[(d+SCAN_STAGES-1)%SCAN_STAGES];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Carry across words
  // ---------------------------------------------------------------------------
  // The carry holds the quadrant count of the last lane of the previous valid
  // word. It is updated once per word, so the loop delay is one word.
  quad_t          carry_r;
  quad_t  [S-1:0] quadrant_r;
  index_t [S-1:0] index_r;
  logic           slip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_r <= '0;
    end else if (i_load[LOAD_CARRY]) begin
      carry_r <= carry_r + local_count[S-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load[LOAD_CARRY]) begin
      for (int s = 0; s < S; s++) begin
        quadrant_r[s] <= carry_r + local_count[s] + wrap_scan_r[SCAN_STAGES-1][s];
      end
      index_r <= index_scan_r[SCAN_STAGES-1];
      slip_r  <= slip_scan_r[SCAN_STAGES-1];
    end
  end

  assign o_index    = index_r;
  assign o_quadrant = quadrant_r;
  assign o_slip     = slip_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Carry and previous estimate move only with a valid word
  a_carry_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      i_load[LOAD_CARRY]
  ) |-> $stable(
      carry_r
  ));

  a_previous_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      i_load[LOAD_STEP]
  ) |-> $stable(
      previous_r
  ));

  a_carry_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({carry_r, previous_r}));

  // The fine phase leaves the quarter circle only below 0 or at its top
  for (genvar s = 0; s < S; s++) begin : g_wrap
    a_wrap_code :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load[LOAD_STEP] |-> wrap_r[s] != 2'd2);
  end
`endif

endmodule
