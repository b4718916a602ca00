// =============================================================================
// ib_regs_stats_formal.sv : proof wrapper of the statistics counters
// =============================================================================

module ib_regs_stats_formal
  import ib_pkg::*;
  import ib_regs_pkg::*;
(
  input logic                i_clk,
  input logic                i_rst_n,
  input logic                i_dp_active_nxt,
  input satword_t [NSAT-1:0] i_sat,
  input logic     [NSAT-1:0] i_sat_valid,
  input logic                i_drop,
  input logic     [     7:0] i_drop_count,
  input logic     [NPOL-1:0] i_slip,
  input logic                i_singular,
  input logic     [NPOL-1:0] i_loss,
  input logic                i_clear
);

  logic [ NPOL-1:0][31:0] o_cfo_est;
  logic [     31:0]       o_tone;
  logic                   o_sat_event;
  logic [NSNAP-1:0][31:0] o_snap;

  // The snapshot is taken in every clock, so that it shows the counters of
  // the clock before. No counter reads the snapshot request.
  ib_regs_stats u_dut (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_dp_active_nxt(i_dp_active_nxt),
    .i_sat          (i_sat),
    .i_sat_valid    (i_sat_valid),
    .i_drop         (i_drop),
    .i_drop_count   (i_drop_count),
    .i_slip         (i_slip),
    .i_singular     (i_singular),
    .i_loss         (i_loss),
    .i_err_pow      ('0),
    .i_sig_pow      ('0),
    .i_snr_valid    (1'b0),
    .i_snr_db       ('0),
    .i_cfo_valid    (1'b0),
    .i_cfo_est      ('0),
    .i_tone_valid   (1'b0),
    .i_tone         ('0),
    .i_lock_word    ('0),
    .i_snap         (1'b1),
    .i_clear        (i_clear),
    .o_cfo_est      (o_cfo_est),
    .o_tone         (o_tone),
    .o_sat_event    (o_sat_event),
    .o_snap         (o_snap)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first clock
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // ---------------------------------------------------------------------------
  // Reference counters
  // ---------------------------------------------------------------------------
  // Each counter adds its step and stops at 2^32 - 1 (register map, statistics)
  function automatic logic [31:0] capped(logic [31:0] count, longint step);
    longint sum;
    sum = longint'(count) + step;
    return (sum > longint'(32'hFFFF_FFFF)) ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  logic     [NSAT-1:0][31:0] sat_ref_r;
  logic     [NSAT-1:0][31:0] sat_ref_nxt;
  logic     [NSAT-1:0][31:0] sat_ref_snap_r;
  satword_t [NSAT-1:0]       sat_staged_r;
  logic     [NSAT-1:0]       sat_staged_valid_r;
  logic     [    31:0]       drop_ref_r;
  logic     [NPOL-1:0][31:0] slip_ref_r;
  logic     [    31:0]       sing_ref_r;
  logic     [    31:0]       loss_ref_r;

  always_comb begin
    for (int k = 0; k < NSAT; k++) begin
      sat_ref_nxt[k] = sat_staged_valid_r[k] ? capped(sat_ref_r[k], longint'(sat_staged_r[k])) :
          sat_ref_r[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_staged_valid_r <= '0;
      sat_ref_r          <= '0;
      sat_ref_snap_r     <= '0;
    end else begin
      sat_staged_r       <= i_sat;
      sat_staged_valid_r <= i_clear ? '0 : i_sat_valid;
      sat_ref_r          <= i_clear ? '0 : sat_ref_nxt;
      sat_ref_snap_r     <= sat_ref_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      drop_ref_r <= '0;
      slip_ref_r <= '0;
      sing_ref_r <= '0;
      loss_ref_r <= '0;
    end else begin
      if (i_drop) drop_ref_r <= capped(drop_ref_r, longint'(i_drop_count));
      for (int p = 0; p < NPOL; p++) if (i_slip[p]) slip_ref_r[p] <= capped(slip_ref_r[p], 1);
      if (i_singular) sing_ref_r <= capped(sing_ref_r, 1);
      loss_ref_r <= capped(loss_ref_r, longint'($countones(i_loss)));
    end
  end

  // Snapshot of the clock before
  logic [    31:0]       drop_snap_r;
  logic [NPOL-1:0][31:0] slip_snap_r;
  logic [    31:0]       sing_snap_r;
  logic [    31:0]       loss_snap_r;

  always_ff @(posedge i_clk) begin
    drop_snap_r <= drop_ref_r;
    slip_snap_r <= slip_ref_r;
    sing_snap_r <= sing_ref_r;
    loss_snap_r <= loss_ref_r;
  end

  logic [NSAT-1:0] sat_ok;

  for (genvar k = 0; k < NSAT; k++) begin : g_sat
    assign sat_ok[k] = o_snap[SN_SAT+k] == sat_ref_snap_r[k];
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic checked_r = 1'b0;

  always_ff @(posedge i_clk) checked_r <= started_r && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (checked_r && i_rst_n) begin
      p_sat_counters : assert (&sat_ok);
      p_drop : assert (o_snap[SN_DROP] == drop_snap_r);
      p_slip_x : assert (o_snap[SN_SLIP_X] == slip_snap_r[0]);
      p_slip_y : assert (o_snap[SN_SLIP_Y] == slip_snap_r[1]);
      p_sing : assert (o_snap[SN_SING] == sing_snap_r);
      p_loss : assert (o_snap[SN_LOSS] == loss_snap_r);
    end
  end

endmodule
