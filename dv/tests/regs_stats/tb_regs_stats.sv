// =============================================================================
// tb_regs_stats.sv : statistics counters, snapshot and interrupts
// =============================================================================

module tb_regs_stats;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  localparam real CLK_PERIOD_NS = 3.125;
  localparam logic [31:0] STAT_MAX = 32'hFFFF_FFFF;

  logic clk = 1'b0;
  logic rst_n;
  int   checks = 0;
  int   errors = 0;

  always #(CLK_PERIOD_NS / 2) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  logic                 psel;
  logic                 penable;
  logic                 pwrite;
  logic     [   AW-1:0] paddr;
  logic     [     31:0] pwdata;
  logic     [      3:0] pstrb;
  logic     [      2:0] pprot;
  logic     [     31:0] prdata;
  logic                 pready;
  logic                 pslverr;
  logic                 dp_rst_n;
  dp_cfg_t              cfg;
  logic                 epoch;
  cd_cfg_t              cd_cfg;
  logic                 bank;
  coef_wr_t             host_wr;
  logic                 rd_pol;
  logic     [LOG2N-1:0] rd_index;
  logic                 gen_start;
  eq_taps_t             taps_out;
  satword_t [ NSAT-1:0] sat;
  logic     [ NSAT-1:0] sat_valid;
  cd_sts_t              cd_sts;
  tr_sts_t              tr_sts;
  eq_sts_t              eq_sts;
  cpr_sts_t             cpr_sts;
  logic                 irq;

  ib_regs u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_psel            (psel),
      .i_penable         (penable),
      .i_pwrite          (pwrite),
      .i_paddr           (paddr),
      .i_pwdata          (pwdata),
      .i_pstrb           (pstrb),
      .i_pprot           (pprot),
      .o_prdata          (prdata),
      .o_pready          (pready),
      .o_pslverr         (pslverr),
      .o_dp_rst_n        (dp_rst_n),
      .o_cfg             (cfg),
      .o_epoch           (epoch),
      .o_cd_cfg          (cd_cfg),
      .o_bank            (bank),
      .o_host_wr         (host_wr),
      .o_rd_pol          (rd_pol),
      .o_rd_index        (rd_index),
      .i_rd_data         ('0),
      .o_gen_start       (gen_start),
      .o_taps            (taps_out),
      .i_taps            ('0),
      .i_epoch_seen      (epoch),
      .i_epoch_seen_valid(1'b1),
      .i_bank_seen       (bank),
      .i_sat             (sat),
      .i_sat_valid       (sat_valid),
      .i_fe_sts          ('0),
      .i_cd_sts          (cd_sts),
      .i_tr_sts          (tr_sts),
      .i_eq_sts          (eq_sts),
      .i_cfo_sts         ('0),
      .i_cpr_sts         (cpr_sts),
      .o_irq             (irq)
  );

  ib_apb_bfm #(
      .AW(AW)
  ) u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  ib_watchdog #(
      .IDLE_CYCLES (0),
      .TOTAL_CYCLES(400000)
  ) u_watchdog (
      .i_clk     (clk),
      .i_progress(1'b1)
  );

  // ---------------------------------------------------------------------------
  // Counter model
  // ---------------------------------------------------------------------------
  // Stimulus changes on the rising edge. On the falling edge the model takes
  // a SNAP in this clock, then the increments presented in it, then a CLEAR.
  // SNAP holds the counts before its clock, and CLEAR wins over the
  // increments of its clock.
  logic [31:0] sat_count             [NSAT];
  logic [31:0] sat_snap              [NSAT];
  logic [31:0] drop_total;
  logic [31:0] slip_total            [NPOL];
  logic [31:0] sing_total;
  int          snaps_with_increment;
  int          snaps_taken;
  int          clears_with_increment;

  function automatic logic [31:0] add_sat(logic [31:0] count, logic [31:0] step);
    logic [32:0] sum;
    sum = {1'b0, count} + {1'b0, step};
    return sum[32] ? STAT_MAX : sum[31:0];
  endfunction

  function automatic void model_reset();
    for (int k = 0; k < NSAT; k++) begin
      sat_count[k] = '0;
      sat_snap[k]  = '0;
    end
    drop_total    = '0;
    slip_total[0] = '0;
    slip_total[1] = '0;
    sing_total    = '0;
  endfunction

  always @(negedge clk) begin
    bit stats_write;
    bit increment;
    stats_write = rst_n && psel && penable && pready && pwrite && paddr == A_STATS_CTRL && pstrb[0];
    increment = 1'b0;
    for (int k = 0; k < NSAT; k++) increment |= sat_valid[k] && sat[k] != 0;
    if (stats_write && pwdata[STATS_SNAP]) begin
      for (int k = 0; k < NSAT; k++) sat_snap[k] = sat_count[k];
      snaps_taken++;
      if (increment) snaps_with_increment++;
    end
    if (rst_n) begin
      for (int k = 0; k < NSAT; k++) begin
        if (sat_valid[k]) sat_count[k] = add_sat(sat_count[k], 32'(sat[k]));
      end
      if (tr_sts.drop) drop_total = add_sat(drop_total, 32'(tr_sts.drop_count));
      for (int p = 0; p < NPOL; p++) if (cpr_sts.slip[p]) slip_total[p] = add_sat(slip_total[p], 1);
      if (eq_sts.singular) sing_total = add_sat(sing_total, 1);
    end
    if (stats_write && pwdata[STATS_CLEAR]) begin
      if (increment) clears_with_increment++;
      for (int k = 0; k < NSAT; k++) sat_count[k] = '0;
      drop_total    = '0;
      slip_total[0] = '0;
      slip_total[1] = '0;
      sing_total    = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  bit sat_random = 1'b0;
  bit sat_full = 1'b0;
  bit sat_zero = 1'b0;
  bit events = 1'b0;
  int inject = -1;  // interrupt source pulsed in the next clock

  always @(posedge clk) begin
    for (int k = 0; k < NSAT; k++) begin
      if (sat_full) begin
        sat[k]       <= '1;
        sat_valid[k] <= 1'b1;
      end else if (sat_zero) begin
        sat[k]       <= '0;
        sat_valid[k] <= 1'b1;
      end else if (inject == IRQ_SAT && k == SAT_CPR) begin
        sat[k]       <= satword_t'(1);
        sat_valid[k] <= 1'b1;
      end else if (sat_random) begin
        sat[k]       <= $urandom_range(3) == 0 ? '0 : satword_t'($urandom_range(4000));
        sat_valid[k] <= $urandom_range(2) != 0;
      end else begin
        sat[k]       <= satword_t'($urandom());
        sat_valid[k] <= 1'b0;
      end
    end
    tr_sts.drop <= (events && $urandom_range(9) == 0) || inject == IRQ_GB_OVERFLOW;
    tr_sts.drop_count <= 8'($urandom());
    cpr_sts.slip <= events ? 2'($urandom_range(
        3
    ) == 0 ? $urandom() : 0) : {inject == IRQ_SLIP_Y, inject == IRQ_SLIP_X};
    eq_sts.singular <= (events && $urandom_range(11) == 0) || inject == IRQ_SINGULAR;
    cd_sts.clamp <= inject == IRQ_CD_CLAMP;
    cd_sts.gen_done <= inject == IRQ_GEN_DONE;
    cd_sts.scan_done <= inject == IRQ_SCAN_DONE;
    inject <= -1;
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic void expect_value(string what, longint got, longint want);
    checks++;
    if (got != want) begin
      errors++;
      $error("%s: got 0x%0h, expected 0x%0h", what, got, want);
    end
  endfunction

  task automatic check_snapshot(string what);
    for (int k = 0; k < NSAT; k++) begin
      u_apb.read_check(A_SAT_BASE + AW'(4 * k), sat_snap[k], $sformatf("%s SAT%0d", what, k));
    end
  endtask

  task automatic check_events(string what);
    u_apb.read_check(A_DROP_COUNT, drop_total, {what, " DROP_COUNT"});
    u_apb.read_check(A_SLIP_X, slip_total[0], {what, " SLIP_X"});
    u_apb.read_check(A_SLIP_Y, slip_total[1], {what, " SLIP_Y"});
    u_apb.read_check(A_SING_COUNT, sing_total, {what, " SING_COUNT"});
    u_apb.read_check(A_LOSS_COUNT, 32'h0, {what, " LOSS_COUNT"});
  endtask

  // SNAP at random points of a random increment stream, some meeting an increment
  task automatic snapshot_cases();
    sat_random = 1'b1;
    for (int n = 0; n < 40; n++) begin
      u_apb.idle($urandom_range(12));
      u_apb.write(A_STATS_CTRL, 32'(1 << STATS_SNAP));
      check_snapshot($sformatf("snapshot %0d", n));
      if (n % 9 == 4) u_apb.write(A_STATS_CTRL, 32'(1 << STATS_CLEAR));
      if (n % 13 == 6) u_apb.write(A_STATS_CTRL, 32'((1 << STATS_SNAP) | (1 << STATS_CLEAR)));
      if (n % 7 == 3) u_apb.write(A_STATS_CTRL, 32'(1 << STATS_SNAP), 4'b0000);
    end
    sat_random = 1'b0;
    u_apb.idle(4);
    u_apb.write(A_STATS_CTRL, 32'(1 << STATS_SNAP));
    check_snapshot("snapshot after the stream");
    checks++;
    if (snaps_with_increment == 0) begin
      errors++;
      $error("no SNAP met an increment in the same clock");
    end
    $display("%0d of %0d snapshots met an increment", snaps_with_increment, snaps_taken);
    checks++;
    if (clears_with_increment == 0) begin
      errors++;
      $error("no CLEAR met an increment in the same clock");
    end

    // The snapshot holds without SNAP
    sat_random = 1'b1;
    u_apb.idle(50);
    sat_random = 1'b0;
    check_snapshot("snapshot held");
  endtask

  // Full-scale words on every stage until every counter saturates
  task automatic saturation_case();
    u_apb.write(A_STATS_CTRL, 32'(1 << STATS_CLEAR));
    sat_full = 1'b1;
    repeat (65540) @(posedge clk);
    u_apb.write(A_STATS_CTRL, 32'(1 << STATS_SNAP));
    repeat (100) @(posedge clk);
    sat_full = 1'b0;
    u_apb.idle(2);
    u_apb.write(A_STATS_CTRL, 32'(1 << STATS_SNAP));
    for (int k = 0; k < NSAT; k++)
      expect_value($sformatf("SAT%0d saturated", k), sat_snap[k], STAT_MAX);
    check_snapshot("saturated");
    u_apb.write(A_STATS_CTRL, 32'(1 << STATS_CLEAR));
    u_apb.write(A_STATS_CTRL, 32'(1 << STATS_SNAP));
    check_snapshot("cleared");
  endtask

  task automatic event_counter_cases();
    events = 1'b1;
    u_apb.idle(300);
    events = 1'b0;
    u_apb.idle(3);
    check_events("events");
    events = 1'b1;
    u_apb.idle(100);
    u_apb.write(A_STATS_CTRL, 32'(1 << STATS_CLEAR));
    u_apb.idle(100);
    events = 1'b0;
    u_apb.idle(3);
    check_events("events after clear");
  endtask

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  task automatic pulse_source(int source);
    case (source)
      IRQ_SWAP_DONE:   u_apb.write(A_CD_CTRL, 32'(1 << CD_CTRL_SWAP));
      IRQ_COMMIT_DONE: u_apb.write(A_CTRL, 32'(1 << CTRL_COMMIT));
      default: begin
        inject = source;
        @(posedge clk);
      end
    endcase
    u_apb.idle(2);
  endtask

  task automatic irq_cases();
    logic [31:0] status;
    for (int source = 0; source < NIRQ; source++) begin
      bit has_source;
      has_source = !(source inside {IRQ_LOCK_LOSS_X, IRQ_LOCK_LOSS_Y, IRQ_LOCK_X, IRQ_LOCK_Y});
      u_apb.write(A_IRQ_STATUS, 32'h3FFF);
      u_apb.write(A_IRQ_ENABLE, 32'h3FFF & ~(32'(1) << source));
      u_apb.idle(2);
      expect_value($sformatf("irq %0d: idle", source), irq, 0);
      if (!has_source) begin
        u_apb.write(A_IRQ_ENABLE, 32'h3FFF);
        u_apb.idle(2);
        u_apb.read_check(A_IRQ_STATUS, 32'h0, $sformatf("irq %0d has no source yet", source));
        expect_value($sformatf("irq %0d: no source", source), irq, 0);
        continue;
      end

      // Sticky, masked, then enabled
      pulse_source(source);
      u_apb.read_check(A_IRQ_STATUS, 32'(1) << source, $sformatf("irq %0d sticky", source));
      expect_value($sformatf("irq %0d: masked", source), irq, 0);
      u_apb.write(A_IRQ_ENABLE, 32'(1) << source);
      expect_value($sformatf("irq %0d: enabled", source), irq, 1);

      // No strobe, no clear; clear with the wrong bit, then the right one
      u_apb.write(A_IRQ_STATUS, 32'h3FFF, 4'b0000);
      u_apb.write(A_IRQ_STATUS, 32'h3FFF & ~(32'(1) << source));
      expect_value($sformatf("irq %0d: other bits cleared", source), irq, 1);
      u_apb.write(A_IRQ_STATUS, 32'(1) << source);
      expect_value($sformatf("irq %0d: cleared", source), irq, 0);
      u_apb.read_check(A_IRQ_STATUS, 32'h0, $sformatf("irq %0d cleared", source));
    end

    // An event in the clock of its clear stays set
    u_apb.write(A_IRQ_ENABLE, 32'(1) << IRQ_SINGULAR);
    fork
      u_apb.write(A_IRQ_STATUS, 32'(1) << IRQ_SINGULAR);
      begin
        @(posedge clk);
        inject = IRQ_SINGULAR;
      end
    join
    u_apb.read(A_IRQ_STATUS, status);
    expect_value("event during its clear", status[IRQ_SINGULAR], 1);
    expect_value("event during its clear: o_irq", irq, 1);
    u_apb.write(A_IRQ_STATUS, 32'h3FFF);

    // Valid words without saturation raise nothing
    sat_zero = 1'b1;
    u_apb.idle(4);
    sat_zero = 1'b0;
    u_apb.idle(2);
    u_apb.read_check(A_IRQ_STATUS, 32'h0, "valid words without saturation");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    snaps_with_increment  = 0;
    snaps_taken           = 0;
    clears_with_increment = 0;
    cd_sts                = '0;
    tr_sts                = '0;
    eq_sts                = '0;
    cpr_sts               = '0;

    rst_n                 = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    model_reset();

    // Datapath disabled, so commits and swaps complete at once
    u_apb.write(A_CTRL, 32'h0);
    snapshot_cases();
    saturation_case();
    event_counter_cases();
    irq_cases();

    checks += u_apb.checks;
    errors += u_apb.errors;
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
