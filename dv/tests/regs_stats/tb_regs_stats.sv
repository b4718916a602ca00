// =============================================================================
// tb_regs_stats.sv : statistics counters, snapshot and interrupts
// =============================================================================

module tb_regs_stats;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  localparam logic [31:0] STAT_MAX = 32'hFFFF_FFFF;
  localparam int WATCHDOG_CYCLES = 400000;

  `include "ib_regs_harness.svh"

  assign rd_data          = '0;
  assign bank_seen        = bank;
  assign epoch_seen       = epoch;
  assign epoch_seen_valid = 1'b1;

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
  logic [31:0] event_snap            [string];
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
    foreach (event_snap[name]) event_snap[name] = '0;
    take_event_snap();
  endfunction

  // Every statistic of the snapshot other than the saturation counters.
  // The datapath stays in reset here, so lock and the estimates read zero.
  function automatic void take_event_snap();
    event_snap["SNR_X"]       = {eq_sts.sig_pow[0], eq_sts.err_pow[0]};
    event_snap["SNR_Y"]       = {eq_sts.sig_pow[1], eq_sts.err_pow[1]};
    event_snap["SLIP_X"]      = slip_total[0];
    event_snap["SLIP_Y"]      = slip_total[1];
    event_snap["SING_COUNT"]  = sing_total;
    event_snap["DROP_COUNT"]  = drop_total;
    event_snap["LOSS_COUNT"]  = '0;
    event_snap["SNR_EST"]     = '0;
    event_snap["STATS_CFO_X"] = '0;
    event_snap["STATS_CFO_Y"] = '0;
    event_snap["STATS_LOCK"]  = '0;
  endfunction

  always @(negedge clk) begin
    bit stats_write;
    bit increment;
    stats_write = rst_n && psel && penable && pready && pwrite && paddr == A_STATS_CTRL && pstrb[0];
    increment = 1'b0;
    for (int k = 0; k < NSAT; k++) increment |= sat_valid[k] && sat[k] != 0;
    if (stats_write && pwdata[STATS_SNAP]) begin
      for (int k = 0; k < NSAT; k++) sat_snap[k] = sat_count[k];
      take_event_snap();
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
    if (events) begin
      eq_sts.err_pow <= {16'($urandom()), 16'($urandom())};
      eq_sts.sig_pow <= {16'($urandom()), 16'($urandom())};
    end
    cd_sts.clamp     <= inject == IRQ_CD_CLAMP;
    cd_sts.gen_done  <= inject == IRQ_GEN_DONE;
    cd_sts.scan_done <= inject == IRQ_SCAN_DONE;
    inject           <= -1;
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

  // The event counters read through the snapshot, so each check takes one
  task automatic check_events(string what);
    u_apb.write(A_STATS_CTRL, 32'(1 << STATS_SNAP));
    u_apb.read_check(A_SNR_X, event_snap["SNR_X"], {what, " SNR_X"});
    u_apb.read_check(A_SNR_Y, event_snap["SNR_Y"], {what, " SNR_Y"});
    u_apb.read_check(A_DROP_COUNT, event_snap["DROP_COUNT"], {what, " DROP_COUNT"});
    u_apb.read_check(A_SLIP_X, event_snap["SLIP_X"], {what, " SLIP_X"});
    u_apb.read_check(A_SLIP_Y, event_snap["SLIP_Y"], {what, " SLIP_Y"});
    u_apb.read_check(A_SING_COUNT, event_snap["SING_COUNT"], {what, " SING_COUNT"});
    u_apb.read_check(A_LOSS_COUNT, event_snap["LOSS_COUNT"], {what, " LOSS_COUNT"});
    u_apb.read_check(A_SNR_EST, event_snap["SNR_EST"], {what, " SNR_EST"});
    u_apb.read_check(A_STATS_CFO_X, event_snap["STATS_CFO_X"], {what, " STATS_CFO_X"});
    u_apb.read_check(A_STATS_CFO_Y, event_snap["STATS_CFO_Y"], {what, " STATS_CFO_Y"});
    u_apb.read_check(A_STATS_LOCK, event_snap["STATS_LOCK"], {what, " STATS_LOCK"});
  endtask

  // Events still arrive while the counters are read, so one snapshot must
  // hold a single instant however long the reads take
  task automatic snapshot_under_events();
    logic [31:0] first[string];
    events = 1'b1;
    u_apb.idle(40);
    u_apb.write(A_STATS_CTRL, 32'(1 << STATS_SNAP));
    foreach (event_snap[name]) first[name] = event_snap[name];
    u_apb.idle(60);
    u_apb.read_check(A_SLIP_X, first["SLIP_X"], "held snapshot SLIP_X");
    u_apb.read_check(A_SLIP_Y, first["SLIP_Y"], "held snapshot SLIP_Y");
    u_apb.read_check(A_SING_COUNT, first["SING_COUNT"], "held snapshot SING_COUNT");
    u_apb.read_check(A_DROP_COUNT, first["DROP_COUNT"], "held snapshot DROP_COUNT");
    u_apb.read_check(A_SNR_X, first["SNR_X"], "held snapshot SNR_X");
    u_apb.read_check(A_SNR_Y, first["SNR_Y"], "held snapshot SNR_Y");
    events = 1'b0;
    u_apb.idle(3);
    checks++;
    if (first["DROP_COUNT"] == drop_total && first["SING_COUNT"] == sing_total) begin
      errors++;
      $error("no event arrived after the snapshot, so it was not exercised");
    end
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
    snapshot_under_events();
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
        u_apb.read_check(A_IRQ_STATUS, 32'h0, $sformatf(
                         "irq %0d: no lock event with the datapath in reset", source));
        expect_value($sformatf("irq %0d: no lock event", source), irq, 0);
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

    report_result();
    $finish;
  end

endmodule
