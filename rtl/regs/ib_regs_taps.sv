// =============================================================================
// ib_regs_taps.sv : equalizer tap window and tap snapshot
// =============================================================================

module ib_regs_taps
  import ib_pkg::*;
  import ib_regs_pkg::*;
(
  input  logic            i_clk,
  input  logic            i_rst_n,
  input  logic     [31:0] i_word,
  input  logic            i_tap_index_wr,
  input  logic            i_tap_data_wr,
  input  logic            i_snap_index_wr,
  input  logic            i_snap_data_rd,
  input  logic            i_take,
  input  eq_taps_t        i_taps,
  output eq_taps_t        o_taps,
  output logic     [31:0] o_tap_index_word,
  output logic     [31:0] o_tap_data_word,
  output logic     [31:0] o_snap_index_word,
  output logic     [31:0] o_snap_data_word
);

  localparam int NFILTER = 4;
  localparam int W_TAPSEL = 5;
  localparam int W_FILTER = 2;
  localparam int TAP_LSB = 0;
  localparam int FILTER_LSB = 8;

  typedef logic [1:0][W_TAP-1:0] tap_t;

  // The window starts as the equalizer's own initial taps, 1.0 in Q2.14 at
  // the centre of xx and yy
  localparam int CENTRE = (EQ_TAPS - 1) / 2;
  localparam tap_t TAP_ONE = {16'd0, 16'h4000};

  function automatic logic [NFILTER-1:0][EQ_TAPS-1:0][$bits(tap_t)-1:0] centre_spike();
    logic [NFILTER-1:0][EQ_TAPS-1:0][$bits(tap_t)-1:0] taps;
    taps            = '0;
    taps[0][CENTRE] = TAP_ONE;
    taps[3][CENTRE] = TAP_ONE;
    return taps;
  endfunction

  typedef struct packed {
    logic [W_FILTER-1:0] filter;
    logic [W_TAPSEL-1:0] tap;
  } tap_index_t;

  function automatic logic [31:0] word_from_index(tap_index_t index);
    logic [31:0] word;
    word                       = '0;
    word[FILTER_LSB+:W_FILTER] = index.filter;
    word[TAP_LSB+:W_TAPSEL]    = index.tap;
    return word;
  endfunction

  // Taps in order, then the next filter
  function automatic tap_index_t index_next(tap_index_t index);
    tap_index_t next;
    if (index.tap == W_TAPSEL'(EQ_TAPS - 1)) begin
      next.tap    = '0;
      next.filter = index.filter + 1'b1;
    end else begin
      next.tap    = index.tap + 1'b1;
      next.filter = index.filter;
    end
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // Tap window
  // ---------------------------------------------------------------------------
  tap_index_t                            word_index;
  tap_index_t                            tap_index_r;
  tap_t       [NFILTER-1:0][EQ_TAPS-1:0] tap_stage_r;
  tap_t       [NFILTER-1:0][EQ_TAPS-1:0] tap_snap_r;

  assign word_index.filter = i_word[FILTER_LSB+:W_FILTER];
  assign word_index.tap    = i_word[TAP_LSB+:W_TAPSEL];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_index_r <= '0;
      tap_stage_r <= centre_spike();
    end else begin
      if (i_tap_index_wr) begin
        tap_index_r <= word_index;
      end else if (i_tap_data_wr) begin
        tap_index_r <= index_next(tap_index_r);
      end
      for (int f = 0; f < NFILTER; f++) begin
        for (int t = 0; t < EQ_TAPS; t++) begin
          if (i_tap_data_wr && tap_index_r.filter == W_FILTER'(f) && tap_index_r.tap == W_TAPSEL'(t)) begin
            tap_stage_r[f][t] <= i_word;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot
  // ---------------------------------------------------------------------------
  tap_index_t snap_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_index_r <= '0;
      tap_snap_r   <= '0;
    end else begin
      if (i_snap_index_wr) begin
        snap_index_r <= word_index;
      end else if (i_snap_data_rd) begin
        snap_index_r <= index_next(snap_index_r);
      end
      if (i_take) begin
        for (int f = 0; f < NFILTER; f++) begin
          for (int t = 0; t < EQ_TAPS; t++) begin
            tap_snap_r[f][t] <= i_taps[f][t];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    o_taps = '0;
    for (int f = 0; f < NFILTER; f++) begin
      for (int t = 0; t < EQ_TAPS; t++) begin
        o_taps[f][t] = tap_stage_r[f][t];
      end
    end
  end

  assign o_tap_index_word  = word_from_index(tap_index_r);
  assign o_snap_index_word = word_from_index(snap_index_r);

  // Decoded reads, since the tap count is not a power of two
  always_comb begin
    o_tap_data_word  = '0;
    o_snap_data_word = '0;
    for (int f = 0; f < NFILTER; f++) begin
      for (int t = 0; t < EQ_TAPS; t++) begin
        if (tap_index_r.filter == W_FILTER'(f) && tap_index_r.tap == W_TAPSEL'(t)) begin
          o_tap_data_word = tap_stage_r[f][t];
        end
        if (snap_index_r.filter == W_FILTER'(f) && snap_index_r.tap == W_TAPSEL'(t)) begin
          o_snap_data_word = tap_snap_r[f][t];
        end
      end
    end
  end

  // Taps past the build's count are never read
  logic unused_taps;
  assign unused_taps = ^i_taps;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); a_tap_index_range :
  assert property (tap_index_r.tap < W_TAPSEL'(EQ_TAPS));

  a_snap_index_range :
  assert property (snap_index_r.tap < W_TAPSEL'(EQ_TAPS));

  a_one_index_write :
  assert property (!(i_tap_index_wr && i_tap_data_wr) && !(i_snap_index_wr && i_snap_data_rd));

  a_taps_stable :
  assert property (!i_tap_data_wr |=> $stable(tap_stage_r));

  // The snapshot takes every tap in the clock of the take and holds it
  for (genvar f = 0; f < NFILTER; f++) begin : g_snap_check
    for (genvar t = 0; t < EQ_TAPS; t++) begin : g_tap
      a_snap_taken :
      assert property (i_take |=> tap_snap_r[f][t] == $past(i_taps[f][t]));

      a_snap_held :
      assert property (!i_take |=> $stable(tap_snap_r[f][t]));
    end
  end
`endif

endmodule
