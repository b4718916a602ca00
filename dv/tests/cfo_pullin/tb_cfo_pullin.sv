// =============================================================================
// tb_cfo_pullin.sv : CFO estimator and loop against the model and channel
// =============================================================================

module tb_cfo_pullin;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int MAX_CYC   = (N == 64) ? 60000 : 8000;
  localparam int MAX_EST   = 256;
  localparam int MAX_CHECK = 64;
  localparam int W_DATA    = NPOL * S * 2 * W_SYM;
  localparam int BAUD_MHZ  = 60000;

  // ---------------------------------------------------------------------------
  // Stimulus and expected values
  // ---------------------------------------------------------------------------
  logic [63:0]       ctrl_mem  [MAX_CYC];
  logic [W_DATA-1:0] data_mem  [MAX_CYC];
  logic [31:0]       freq_mem  [MAX_CYC];
  logic [63:0]       est_mem   [MAX_EST];
  logic [95:0]       check_mem [MAX_CHECK];
  int                n_cycles;
  int                n_data;
  int                n_freq;
  int                n_est;
  int                n_check;

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  logic                       clk      = 1'b0;
  logic                       rst_n    = 1'b0;
  logic                       valid    = 1'b0;
  logic                       cma_met  = 1'b0;
  logic                       singular = 1'b0;
  acq_ctl_t                   acq      = '0;
  csym_t    [NPOL-1:0][S-1:0] data     = '0;
  side_t                      side     = '0;
  cfo_cfg_t                   cfg      = '0;
  logic                       epoch    = 1'b0;
  logic                       out_valid;
  csym_t    [NPOL-1:0][S-1:0] out_data;
  side_t                      out_side;
  satword_t                   out_sat;
  cfo_sts_t                   out_sts;

  always #1.5625 clk = ~clk;

  ib_cfo u_dut (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_valid    (valid),
    .i_data     (data),
    .i_side     (side),
    .i_cfg      (cfg),
    .i_epoch    (epoch),
    .i_cma_met  (cma_met),
    .i_singular (singular),
    .i_acq      (acq),
    .o_valid    (out_valid),
    .o_data     (out_data),
    .o_side     (out_side),
    .o_sat      (out_sat),
    .o_sts      (out_sts)
  );

  ib_watchdog #(
    .IDLE_CYCLES  (0),
    .TOTAL_CYCLES (MAX_CYC + 100)
  ) u_watchdog (
    .i_clk      (clk),
    .i_progress (1'b1)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int checks     = 0;
  int errors     = 0;
  int words      = 0;
  int estimates  = 0;
  int next_check = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("%s", what);
    end
  endtask

  function automatic int mhz(logic signed [31:0] turns);
    return int'(real'(turns) / 4294967296.0 * real'(BAUD_MHZ));
  endfunction

  // Frequency of the word taken in the previous clock, and the channel
  // offset at the scheduled words
  task automatic check_word();
    logic signed [31:0] error;
    check(out_sts.freq == freq_mem[words],
          $sformatf("word %0d: frequency %h, expected %h", words, out_sts.freq, freq_mem[words]));
    if (next_check < n_check && check_mem[next_check][95:64] == words) begin
      error = out_sts.freq - check_mem[next_check][63:32];
      check((error <= $signed(check_mem[next_check][31:0])) && (-error <= $signed(check_mem[next_check][31:0])),
            $sformatf("word %0d: %0d MHz off the channel, tolerance %0d MHz", words, mhz(error),
                      mhz(check_mem[next_check][31:0])));
      $display("word %0d: %0d MHz off the channel offset, tolerance %0d MHz", words, mhz(error),
               mhz(check_mem[next_check][31:0]));
      next_check++;
    end
    words++;
  endtask

  task automatic check_estimate();
    if (estimates < n_est) begin
      check(out_sts.est[0] == est_mem[estimates][31:0] && out_sts.est[1] == est_mem[estimates][63:32],
            $sformatf("estimate %0d: %h %h, expected %h %h", estimates, out_sts.est[0], out_sts.est[1],
                      est_mem[estimates][31:0], est_mem[estimates][63:32]));
    end
    estimates++;
  endtask

  // ---------------------------------------------------------------------------
  // Replay
  // ---------------------------------------------------------------------------
  string dir;
  int    fd;
  int    data_index;
  logic  took_word;

  initial begin
    if (!$value$plusargs("builddir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/sizes.txt"}, "r");
    if (fd == 0) $fatal(1, "sizes.txt missing");
    if ($fscanf(fd, "%d %d %d %d %d", n_cycles, n_data, n_freq, n_est, n_check) != 5) begin
      $fatal(1, "sizes.txt unreadable");
    end
    $fclose(fd);
    if (n_cycles > MAX_CYC || n_est > MAX_EST || n_check > MAX_CHECK) $fatal(1, "schedule too long");
    $readmemh({dir, "/ctrl.hex"}, ctrl_mem);
    $readmemh({dir, "/data.hex"}, data_mem);
    $readmemh({dir, "/freq.hex"}, freq_mem);
    $readmemh({dir, "/est.hex"}, est_mem);
    $readmemh({dir, "/check.hex"}, check_mem);

    data_index = 0;
    took_word  = 1'b0;
    for (int cycle = 0; cycle <= n_cycles; cycle++) begin
      @(negedge clk);
      if (took_word) check_word();
      if (out_sts.est_valid) check_estimate();
      if (cycle < n_cycles) begin
        rst_n        = ctrl_mem[cycle][0];
        valid        = ctrl_mem[cycle][1];
        side.epoch   = ctrl_mem[cycle][2];
        side.bank    = 1'b0;
        epoch        = ctrl_mem[cycle][3];
        cma_met      = ctrl_mem[cycle][4];
        singular     = ctrl_mem[cycle][5];
        acq.restart  = ctrl_mem[cycle][6];
        acq.run      = ctrl_mem[cycle][7];
        cfg.freeze   = ctrl_mem[cycle][8];
        cfg.preset   = ctrl_mem[cycle][9];
        cfg.gain     = ctrl_mem[cycle][15:12];
        cfg.avg      = ctrl_mem[cycle][19:16];
        cfg.freq     = ctrl_mem[cycle][63:32];
        took_word    = rst_n && valid;
        if (took_word) begin
          data = data_mem[data_index];
          data_index++;
        end else begin
          data = '0;
        end
      end else begin
        took_word = 1'b0;
      end
    end

    check(words == n_freq, $sformatf("%0d words, expected %0d", words, n_freq));
    check(estimates == n_est, $sformatf("%0d estimates, expected %0d", estimates, n_est));
    check(next_check == n_check, $sformatf("%0d channel checks, expected %0d", next_check, n_check));
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks, %0d words, %0d estimates)", checks, words, estimates);
    end else begin
      $error("TEST FAILED (%0d of %0d checks)", errors, checks);
    end
    $finish;
  end

endmodule
