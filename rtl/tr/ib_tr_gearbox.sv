// =============================================================================
// ib_tr_gearbox.sv : symbol gearbox to words of S symbols
// =============================================================================

module ib_tr_gearbox
  import ib_pkg::*;
  import ib_tr_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Symbols of one word, lanes 0 to i_count - 1
  input logic                 i_valid,
  input logic    [W_LANE-1:0] i_count,
  input tr_sym_t [ LANES-1:0] i_sym,

  output logic            o_valid,
  output tr_sym_t [S-1:0] o_sym,
  output logic            o_drop,
  output logic    [  7:0] o_drop_count
);

  localparam int W_SHIFT = $clog2(BACKLOG + 1);

  if (LANES > 255) begin : g_drop_width_check
    $error("drop count does not fit eight bits");
  end

  // ---------------------------------------------------------------------------
  // Fill and accepted symbols
  // ---------------------------------------------------------------------------
  logic [W_FILL-1:0] fill_r;
  logic [W_FILL-1:0] room;
  logic [W_FILL-1:0] arriving;
  logic [W_FILL-1:0] taken;
  logic [W_FILL-1:0] total;
  logic              emit;

  assign room     = W_FILL'(QUEUE) - fill_r;
  assign arriving = i_valid ? W_FILL'(i_count) : '0;
  assign taken    = (arriving < room) ? arriving : room;
  assign total    = fill_r + taken;
  assign emit     = total >= W_FILL'(S);

  // ---------------------------------------------------------------------------
  // Arriving symbols shifted behind the backlog
  // ---------------------------------------------------------------------------
  logic [W_SHIFT-1:0] shift;

  assign shift = W_SHIFT'(fill_r);

  // One unpacked array per shifter level keeps the lint and simulation models
  // from treating the whole network as one wide vector
  for (genvar k = 0; k <= W_SHIFT; k++) begin : g_level
    tr_sym_t slot[QUEUE];

    for (genvar j = 0; j < QUEUE; j++) begin : g_slot
      if (k == 0 && j < LANES) begin : g_sym
        assign slot[j] = i_sym[j];
      end else if (k == 0) begin : g_zero
        assign slot[j] = '0;
      end else if (j >= (1 << (k == 0 ? 0 : k - 1))) begin : g_move
        assign slot[j] = shift[k-1] ? g_level[k-1].slot[j-(1<<(k-1))] : g_level[k-1].slot[j];
      end else begin : g_fill
        assign slot[j] = shift[k-1] ? '0 : g_level[k-1].slot[j];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Backlog and emission
  // ---------------------------------------------------------------------------
  tr_sym_t backlog_r[BACKLOG];
  tr_sym_t merged   [  QUEUE];

  always_comb begin
    for (int j = 0; j < QUEUE; j++) begin
      merged[j] = (j < BACKLOG && W_FILL'(j) < fill_r) ? backlog_r[(j<BACKLOG)?j : 0] : g_level[W_SHIFT].slot[j];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else begin
      fill_r <= emit ? total - W_FILL'(S) : total;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < BACKLOG; j++) begin
      backlog_r[j] <= emit ? merged[S+j] : merged[j];
    end
  end

  // ---------------------------------------------------------------------------
  // Output word and drop status
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid      <= 1'b0;
      o_drop       <= 1'b0;
      o_drop_count <= '0;
    end else begin
      o_valid      <= emit;
      o_drop       <= taken != arriving;
      o_drop_count <= 8'(arriving - taken);
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      for (int s = 0; s < S; s++) begin
        o_sym[s] <= merged[s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Occupancy bounds
  a_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= W_FILL'(BACKLOG));

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_count <= W_LANE'(LANES));

  // Output only from a full word
  a_emit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(total) >= W_FILL'(S));

  // Conservation: arrived = emitted + dropped + held
  longint arrived_total;
  longint emitted_total;
  longint dropped_total;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrived_total <= 0;
      emitted_total <= 0;
      dropped_total <= 0;
    end else begin
      arrived_total <= arrived_total + longint'(arriving);
      emitted_total <= emitted_total + (emit ? longint'(S) : 0);
      dropped_total <= dropped_total + longint'(arriving) - longint'(taken);
    end
  end

  a_conserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    arrived_total == emitted_total + dropped_total + longint'(fill_r));

  // Order, no loss and no repeat: a plain queue of the accepted symbols
  tr_sym_t expect_q  [$];
  logic    expect_ok;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_q.delete();
      expect_ok <= 1'b1;
    end else begin
      for (int j = 0; j < LANES; j++) begin
        if (j < int'(taken)) expect_q.push_back(i_sym[j]);
      end
      if (emit) begin
        expect_ok <= 1'b1;
        for (int s = 0; s < S; s++) begin
          if (merged[s] !== expect_q[s]) expect_ok <= 1'b0;
        end
        for (int s = 0; s < S; s++) begin
          void'(expect_q.pop_front());
        end
      end
    end
  end

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) expect_ok);

  // No unknown value leaves
  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_sym));

  a_known_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_drop, o_drop_count}));
`endif

endmodule
