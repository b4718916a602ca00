// =============================================================================
// tb_demap_unit.sv : demapper unit test, schedule replay against the model
// =============================================================================

module tb_demap_unit;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int LATENCY  = 5;
  localparam int MAX_CYC  = 1024;
  localparam int MAX_TAB  = 16;
  localparam int W_DATA   = NPOL * S * 2 * W_SYM;
  localparam int W_OUT    = NPOL * S * 4 * W_LLR;
  localparam int W_EXPECT = W_OUT + 18;

  // ---------------------------------------------------------------------------
  // Stimulus and expected words
  // ---------------------------------------------------------------------------
  logic [15:0]         ctrl_mem   [MAX_CYC];
  logic [W_DATA-1:0]   data_mem   [MAX_CYC];
  logic [W_EXPECT-1:0] expect_mem [MAX_CYC];
  logic [15:0]         table_mem  [MAX_TAB];
  int                  n_cycles;
  int                  n_expect;
  int                  n_table;

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  logic                       clk   = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       valid = 1'b0;
  csym_t    [NPOL-1:0][S-1:0] data;
  side_t                      side;
  dm_cfg_t                    cfg;
  logic                       epoch;
  logic                       out_valid;
  llr_t [NPOL-1:0][S-1:0][3:0] out_data;
  side_t                      out_side;
  satword_t                   out_sat;
  snr_sts_t                   out_snr;

  always #1.5625 clk = ~clk;

  ib_demap u_dut (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_valid (valid),
    .i_data  (data),
    .i_side  (side),
    .i_cfg   (cfg),
    .i_epoch (epoch),
    .o_valid (out_valid),
    .o_data  (out_data),
    .o_side  (out_side),
    .o_sat   (out_sat),
    .o_snr   (out_snr)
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
      check(out_data == W_OUT'(expected), $sformatf("word %0d: LLRs differ", seen));
      check(out_side == expected[W_OUT+:2], $sformatf("word %0d: side differs", seen));
      check(out_sat == expected[W_OUT+2+:16],
            $sformatf("word %0d: clip count %0d, expected %0d", seen, out_sat, expected[W_OUT+2+:16]));
      if (out_data != W_OUT'(expected)) begin
        for (int p = 0; p < NPOL; p++) begin
          for (int s = 0; s < S; s++) begin
            for (int b = 0; b < 4; b++) begin
              if (out_data[p][s][b] != expected[(4*(p*S+s)+b)*W_LLR+:W_LLR]) begin
                $display("  pol %0d symbol %0d bit %0d: %0d, expected %0d", p, s, b,
                         out_data[p][s][b], $signed(expected[(4*(p*S+s)+b)*W_LLR+:W_LLR]));
              end
            end
          end
        end
      end
    end
    if (out_valid) seen++;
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
      end
      if (cycle < n_cycles) begin
        rst_n      = ctrl_mem[cycle][0];
        valid      = ctrl_mem[cycle][1];
        side.epoch = ctrl_mem[cycle][2];
        side.bank  = ctrl_mem[cycle][3];
        epoch      = ctrl_mem[cycle][4];
        cfg        = '0;
        cfg.diff      = ctrl_mem[cycle][5];
        cfg.pol_swap  = ctrl_mem[cycle][6];
        cfg.scale_ovr = ctrl_mem[cycle][7];
        cfg.scale     = table_mem[ctrl_mem[cycle][15:8]];
        data       = data_mem[cycle];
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
