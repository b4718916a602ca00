// =============================================================================
// tb_eq.sv : equalizer unit test, schedule replay against the model
// =============================================================================

module tb_eq;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int LATENCY  = 6;
  localparam int MAX_CYC  = 1024;
  localparam int MAX_TAB  = 16;
  localparam int W_DATA   = NPOL * S * 2 * 2 * WE;
  localparam int W_OUT    = NPOL * S * 2 * W_SYM;
  localparam int W_EXPECT = W_OUT + 18;
  localparam int W_TABLE  = $bits(eq_taps_t);

  // ---------------------------------------------------------------------------
  // Stimulus and expected words
  // ---------------------------------------------------------------------------
  logic [15:0]         ctrl_mem   [MAX_CYC];
  logic [W_DATA-1:0]   data_mem   [MAX_CYC];
  logic [W_EXPECT-1:0] expect_mem [MAX_CYC];
  logic [W_TABLE-1:0]  table_mem  [MAX_TAB];
  int                  n_cycles;
  int                  n_expect;
  int                  n_table;

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic                          valid = 1'b0;
  ce_t      [NPOL-1:0][S-1:0][1:0] data;
  side_t                         side;
  eq_cfg_t                       cfg;
  logic                          epoch;
  eq_taps_t                      taps;
  acq_ctl_t                      acq = '0;
  logic                          out_valid;
  csym_t    [NPOL-1:0][S-1:0]    out_data;
  side_t                         out_side;
  satword_t                      out_sat;
  eq_taps_t                      out_taps;
  eq_sts_t                       out_sts;

  always #1.5625 clk = ~clk;

  ib_eq u_dut (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_valid (valid),
    .i_data  (data),
    .i_side  (side),
    .i_cfg   (cfg),
    .i_epoch (epoch),
    .i_taps  (taps),
    .i_acq   (acq),
    .o_valid (out_valid),
    .o_data  (out_data),
    .o_side  (out_side),
    .o_sat   (out_sat),
    .o_taps  (out_taps),
    .o_sts   (out_sts)
  );

  ib_watchdog #(
    .IDLE_CYCLES  (2000),
    .TOTAL_CYCLES (MAX_CYC + 100)
  ) u_watchdog (
    .i_clk      (clk),
    .i_progress (1'b1)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int checks = 0;
  int errors = 0;
  int seen   = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // Output valid expected from the latency and the reset
  function automatic bit valid_expected(int cycle);
    if (cycle < LATENCY) return 1'b0;
    for (int u = cycle - LATENCY; u < cycle; u++) begin
      if (!ctrl_mem[u][0]) return 1'b0;
    end
    return ctrl_mem[cycle-LATENCY][1];
  endfunction

  task automatic check_output(int cycle);
    logic [W_EXPECT-1:0] expected;
    check(out_valid == valid_expected(cycle), $sformatf("cycle %0d: valid %0b", cycle, out_valid));
    if (out_valid && seen < n_expect) begin
      expected = expect_mem[seen];
      check(out_data == W_OUT'(expected), $sformatf("word %0d: symbols differ", seen));
      check(out_side == expected[W_OUT+:2], $sformatf("word %0d: side differs", seen));
      check(out_sat == expected[W_OUT+2+:16],
            $sformatf("word %0d: clip count %0d, expected %0d", seen, out_sat, expected[W_OUT+2+:16]));
      if (out_data != W_OUT'(expected)) begin
        for (int p = 0; p < NPOL; p++) begin
          for (int s = 0; s < S; s++) begin
            if (out_data[p][s] != expected[(p*S+s)*2*W_SYM+:2*W_SYM]) begin
              $display("  pol %0d symbol %0d: %0d %0d, expected %0d %0d", p, s,
                       out_data[p][s].re, out_data[p][s].im,
                       $signed(expected[(p*S+s)*2*W_SYM+:W_SYM]),
                       $signed(expected[(p*S+s)*2*W_SYM+W_SYM+:W_SYM]));
            end
          end
        end
      end
    end
    if (out_valid) seen++;
  endtask

  // Live taps by the load rules, updated after every cycle
  eq_taps_t taps_model;
  logic     epoch_model;

  function automatic eq_taps_t window_taps(int select);
    eq_taps_t window;
    window = table_mem[select];
    for (int f = 0; f < 4; f++) begin
      for (int t = EQ_TAPS; t < EQ_TAPS_MAX; t++) begin
        window[f][t] = '0;
      end
    end
    return window;
  endfunction

  task automatic update_taps(int cycle);
    logic [15:0] c;
    c = ctrl_mem[cycle];
    if (!c[0]) begin
      epoch_model = c[4];
      if (c[5]) begin
        taps_model = window_taps(c[15:8]);
      end else begin
        taps_model = '0;
        taps_model[0][(EQ_TAPS-1)/2][0] = 16'h4000;
        taps_model[3][(EQ_TAPS-1)/2][0] = 16'h4000;
      end
    end else if (c[1] && c[2] != epoch_model) begin
      epoch_model = c[2];
      if (c[5]) taps_model = window_taps(c[15:8]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Replay
  // ---------------------------------------------------------------------------
  string dir;
  int    fd;

  initial begin
    if (!$value$plusargs("builddir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/sizes.txt"}, "r");
    if (fd == 0) $fatal(1, "sizes.txt missing");
    if ($fscanf(fd, "%d %d %d", n_cycles, n_expect, n_table) != 3) $fatal(1, "sizes.txt unreadable");
    $fclose(fd);
    if (n_cycles > MAX_CYC || n_expect > MAX_CYC || n_table > MAX_TAB) $fatal(1, "schedule too long");
    $readmemh({dir, "/ctrl.hex"}, ctrl_mem);
    $readmemh({dir, "/data.hex"}, data_mem);
    $readmemh({dir, "/expect.hex"}, expect_mem);
    $readmemh({dir, "/table.hex"}, table_mem);

    for (int cycle = 0; cycle <= n_cycles; cycle++) begin
      @(negedge clk);
      if (cycle > 0) begin
        check_output(cycle);
        update_taps(cycle - 1);
        check(out_taps == taps_model, $sformatf("cycle %0d: live taps differ", cycle));
      end
      if (cycle < n_cycles) begin
        rst_n         = ctrl_mem[cycle][0];
        valid         = ctrl_mem[cycle][1];
        side.epoch    = ctrl_mem[cycle][2];
        side.bank     = ctrl_mem[cycle][3];
        epoch         = ctrl_mem[cycle][4];
        cfg           = '0;
        cfg.load_taps = ctrl_mem[cycle][5];
        cfg.mode      = 2'(cycle);
        taps          = table_mem[ctrl_mem[cycle][15:8]];
        data          = data_mem[cycle];
      end
    end

    check(seen == n_expect, $sformatf("%0d output words, expected %0d", seen, n_expect));
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks, %0d words)", checks, seen);
    end else begin
      $error("TEST FAILED (%0d of %0d checks)", errors, checks);
    end
    $finish;
  end

endmodule
