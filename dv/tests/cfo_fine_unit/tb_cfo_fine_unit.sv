// =============================================================================
// tb_cfo_fine_unit.sv : phase-search term, clock-exact pending step
// =============================================================================

module tb_cfo_fine_unit;

  import ib_pkg::*;
  import ib_cfo_pkg::*;

  localparam int MAX_CYCLES = 4096;
  localparam int NSEG = ib_cpr_pkg::NSEG;
  localparam int W_PH = ib_cpr_pkg::W_PHASE_CPR;
  localparam int W_PHASES = NPOL * NSEG * W_PH;
  localparam int W_STIM = W_PHASES + 10;
  localparam int NTRACE = 2;
  localparam int LATENCY[NTRACE] = '{4, 5};

  // ---------------------------------------------------------------------------
  // Clock and unit
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;

  always #1.5625 clk = ~clk;

  logic                                      rst_n = 1'b0;
  logic                                      valid = 1'b0;
  ib_cpr_pkg::cpr_phase_t                    phase = '0;
  logic                   [W_FINE_SHIFT-1:0] shift = '0;
  logic                   [W_FINE_SHIFT-1:0] shift_active = '0;
  logic                   [W_FINE_SHIFT-1:0] shift_pending = '1;
  logic                                      shift_load = 1'b0;
  logic                                      enable = 1'b0;
  logic                                      nco_load = 1'b0;
  logic                                      taken = 1'b0;
  logic                                      pending;
  logic signed            [      W_FREQ-1:0] step;
  logic                                      progress = 1'b0;

  ib_cfo_fine u_fine (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_valid        (valid),
    .i_phase        (phase),
    .i_shift        (shift_active),
    .i_shift_pending(shift_pending),
    .i_shift_load   (shift_load),
    .i_enable       (enable),
    .i_nco_load     (nco_load),
    .i_start        (1'b0),
    .i_taken        (taken),
    .o_pending      (pending),
    .o_step         (step),
    .o_diff_valid   (),
    .o_diff         (),
    .o_advance      (),
    .o_accept       (),
    .o_fresh        ()
  );

  ib_watchdog #(
    .IDLE_CYCLES (100),
    .TOTAL_CYCLES(MAX_CYCLES + 100)
  ) u_watchdog (
    .i_clk     (clk),
    .i_progress(progress)
  );

  // ---------------------------------------------------------------------------
  // Script
  // ---------------------------------------------------------------------------
  // Stimulus rows: reset, valid, load, apply, enable, shift, report valid, phases
  // Expected rows: pending and step of each trace, 32 bits each
  string                   builddir;
  int                      seed;
  int                      n_cycles;
  logic  [     W_STIM-1:0] stim_mem  [MAX_CYCLES];
  logic  [32*2*NTRACE-1:0] expect_mem[MAX_CYCLES];

  task automatic read_script();
    int fd;
    if (!$value$plusargs("builddir=%s", builddir)) begin
      $fatal(1, "tb_cfo_fine_unit: no +builddir");
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    fd = $fopen($sformatf("%s/sizes_%0d.txt", builddir, seed), "r");
    if (fd == 0) begin
      $fatal(1, "tb_cfo_fine_unit: no script for seed %0d", seed);
    end
    void'($fscanf(fd, "%d", n_cycles));
    $fclose(fd);
    if (n_cycles > MAX_CYCLES || n_cycles == 0) begin
      $fatal(1, "tb_cfo_fine_unit: script size out of range");
    end
    $readmemh($sformatf("%s/stim_%0d.hex", builddir, seed), stim_mem);
    $readmemh($sformatf("%s/expect_%0d.hex", builddir, seed), expect_mem);
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // Each trace is compared on every clock, the step only while it waits
  int    checks = 0;
  int    takes = 0;
  int    errors     [NTRACE] = '{0, 0};
  int    first_bad  [NTRACE] = '{-1, -1};
  string first_msg  [NTRACE];

  task automatic check_cycle(int cycle);
    logic                     want_pending;
    logic signed [W_FREQ-1:0] want_step;
    int                       base;
    checks++;
    for (int t = 0; t < NTRACE; t++) begin
      base         = 32 * 2 * (NTRACE - 1 - t);
      want_pending = expect_mem[cycle][base+32+:32] != 0;
      want_step    = expect_mem[cycle][base+:32];
      if (pending !== want_pending || (want_pending && step !== want_step)) begin
        errors[t]++;
        if (first_bad[t] < 0) begin
          first_bad[t] = cycle;
          first_msg[t] = $sformatf(
              "clock %0d: pending %b step %0d, expected pending %b step %0d",
              cycle,
              pending,
              step,
              want_pending,
              want_step
          );
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  logic [W_STIM-1:0] row;
  logic              apply;
  int                matched;

  initial begin
    read_script();

    for (int c = 0; c < n_cycles; c++) begin
      @(negedge clk);
      check_cycle(c);

      row           = stim_mem[c];
      rst_n         = row[W_PHASES+9];
      valid         = row[W_PHASES+8];
      nco_load      = row[W_PHASES+7];
      apply         = row[W_PHASES+6];
      enable        = row[W_PHASES+5];
      shift         = row[W_PHASES+1+:4];
      phase.valid   = row[W_PHASES];
      phase.phase   = row[W_PHASES-1:0];
      progress      = ~progress;

      // The script shift comes from one source and its complement from the
      // other, so a wrong source select changes the step
      shift_load    = ((c * 7 + seed) % 3) == 0;
      shift_active  = shift_load ? ~shift : shift;
      shift_pending = shift_load ? shift : ~shift;

      // A word takes the waiting step unless it loads or applies a tracking step
      taken         = valid && !nco_load && !apply && enable && pending;
      takes += taken;
    end
    @(negedge clk);

    matched = -1;
    for (int t = NTRACE - 1; t >= 0; t--) begin
      if (errors[t] == 0) begin
        matched = t;
      end
    end
    if (matched >= 0 && takes > 0) begin
      $display(
          "tb_cfo_fine_unit: seed %0d, %0d clocks, %0d takes, matches a report latency of %0d clocks",
          seed, checks, takes, LATENCY[matched]);
      $display("TEST PASSED");
    end else begin
      for (int t = 0; t < NTRACE; t++) begin
        $error("tb_cfo_fine_unit: latency %0d: %0d clocks differ, first at %s", LATENCY[t],
               errors[t], first_msg[t]);
      end
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
