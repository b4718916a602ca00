// =============================================================================
// tb_cdest_scan.sv : dispersion scan against the reference model
// =============================================================================

module tb_cdest_scan;

  timeunit 1ns; timeprecision 1ps;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  localparam int KIND_RUN = 0;
  localparam int KIND_DP_RESET = 1;
  localparam int KIND_RESTART = 2;
  localparam int MAX_BLOCKS = 3;

  logic                            clk = 1'b0;
  logic                            rst_n;
  logic                            dp_rst_n;
  cd_cfg_t                         cfg;
  logic                            start;
  logic                            scan_start;
  logic                            bank;
  logic                            swap_pending;
  logic                            spec_valid;
  cd_t         [  NPOL-1:0][N-1:0] spec;
  coef_wr_t    [G_COEF-1:0]        wr;
  cd_sts_t                         sts;
  logic signed [      15:0]        scan_disp;

  always #1.5625 clk = ~clk;

  ib_cdest u_dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_dp_rst_n    (dp_rst_n),
    .i_cfg         (cfg),
    .i_start       (start),
    .i_scan_start  (scan_start),
    .i_bank        (bank),
    .i_swap_pending(swap_pending),
    .i_spec_valid  (spec_valid),
    .i_spec        (spec),
    .o_wr          (wr),
    .o_sts         (sts),
    .o_scan_disp   (scan_disp)
  );

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  int                   checks = 0;
  int                   errors = 0;
  int                   cycle = 0;
  int                   done_cycle = -1;
  int                   done_count = 0;
  int                   clamp_count = 0;
  int                   swap_cycle = -1;
  int                   write_count = 0;
  int                   busy_clocks = 0;
  int                   done_disp = 0;
  longint               done_tone = 0;
  logic signed [WF-1:0] got_re          [2][N];
  logic signed [WF-1:0] got_im          [2][N];
  logic                 progress;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (sts.scan_busy) busy_clocks++;
      if (sts.scan_done) begin
        done_cycle = cycle;
        done_disp  = int'(scan_disp);
        done_tone  = longint'(sts.tone);
        done_count++;
      end
      if (sts.clamp) clamp_count++;
      for (int i = 0; i < G_COEF; i++) begin
        if (wr[i].valid) begin
          check(wr[i].bank == !bank, "write to the active bank");
          got_re[wr[i].pol][wr[i].index] = wr[i].re;
          got_im[wr[i].pol][wr[i].index] = wr[i].im;
          write_count++;
        end
      end
      if (sts.swap_req) begin
        swap_cycle = cycle;
        bank <= !bank;
      end
    end
  end

  assign progress = sts.scan_busy || sts.gen_busy || scan_start;

  ib_watchdog #(
    .IDLE_CYCLES (20000),
    .TOTAL_CYCLES(2000000)
  ) u_watchdog (
    .i_clk     (clk),
    .i_progress(progress)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int   blk_re   [MAX_BLOCKS][2][N];
  int   blk_im   [MAX_BLOCKS][2][N];
  logic valid_pat[        ];

  task automatic present(input int t, input int nblocks, inout int seen);
    spec_valid = (t < valid_pat.size()) ? valid_pat[t] : 1'b1;
    for (int pol = 0; pol < 2; pol++) begin
      for (int k = 0; k < N; k++) begin
        spec[pol][k].re = WD'(blk_re[seen%nblocks][pol][k]);
        spec[pol][k].im = WD'(blk_im[seen%nblocks][pol][k]);
      end
    end
    if (spec_valid) seen++;
  endtask

  initial begin
    string builddir;
    int    fd;
    int    n_file;
    int    n_cases;
    int    seed;

    if (!$value$plusargs("builddir=%s", builddir)) builddir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fd = $fopen({builddir, "/cdest_scan_cases.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/cdest_scan_cases.txt", builddir);
    if ($fscanf(fd, "%d %d", n_file, n_cases) != 2) $fatal(1, "bad header");
    if (n_file != N) $fatal(1, "cases are for N = %0d, build has N = %0d", n_file, N);

    rst_n        = 1'b0;
    dp_rst_n     = 1'b0;
    start        = 1'b0;
    scan_start   = 1'b0;
    bank         = 1'b0;
    swap_pending = 1'b0;
    spec_valid   = 1'b0;
    spec         = '0;
    cfg          = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n    = 1'b1;
    dp_rst_n = 1'b1;
    @(negedge clk);
    check(!sts.scan_busy && !sts.scan_done && sts.tone == '0 && scan_disp == '0,
          "scan idle after reset");

    for (int c = 0; c < n_cases; c++) begin
      int     kind;
      int     base;
      int     step;
      int     count;
      int     blocks;
      int     src;
      int     hold;
      int     event_clock;
      int     nblocks;
      int     nclocks;
      string  pattern;
      int     exp_done;
      int     exp_result;
      int     exp_disp;
      int     exp_over;
      longint exp_tone;
      int     exp_re      [N];
      int     exp_im      [N];
      int     seen;
      int     start_cycle;
      int     last_tone;
      int     last_disp;
      int     horizon;

      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d",
              kind,
              base,
              step,
              count,
              blocks,
              src,
              hold,
              event_clock,
              nblocks,
              nclocks
          ) != 10)
        $fatal(1, "bad case %0d", c);
      if ($fscanf(fd, "%s", pattern) != 1) $fatal(1, "bad pattern of case %0d", c);
      if ($fscanf(fd, "%d %d %d %d %d", exp_done, exp_result, exp_disp, exp_over, exp_tone) != 5)
        $fatal(1, "bad result of case %0d", c);
      for (int b = 0; b < nblocks; b++) begin
        for (int pol = 0; pol < 2; pol++) begin
          for (int k = 0; k < N; k++) begin
            if ($fscanf(fd, "%d %d", blk_re[b][pol][k], blk_im[b][pol][k]) != 2)
              $fatal(1, "bad block %0d of case %0d", b, c);
          end
        end
      end
      if (src != 0 && kind != KIND_DP_RESET) begin
        for (int k = 0; k < N; k++) begin
          if ($fscanf(fd, "%d %d", exp_re[k], exp_im[k]) != 2) $fatal(1, "bad bank of case %0d", c);
        end
      end
      valid_pat = new[nclocks];
      for (int t = 0; t < nclocks; t++) valid_pat[t] = (pattern[t] == "1");

      cfg             = cd_cfg_t'({$urandom(), $urandom(), $urandom()});
      cfg.src_gen     = src[0];
      cfg.window      = 1'b0;
      cfg.scan_base   = 16'(base);
      cfg.scan_step   = 16'(step);
      cfg.scan_count  = 8'(count);
      cfg.scan_blocks = 8'(blocks);
      done_cycle      = -1;
      done_count      = 0;
      clamp_count     = 0;
      swap_cycle      = -1;
      write_count     = 0;
      busy_clocks     = 0;
      last_tone       = int'(sts.tone);
      last_disp       = int'(scan_disp);
      seen            = 0;

      // start clock is relative clock 0
      @(negedge clk);
      scan_start   = 1'b1;
      swap_pending = (src != 0) && (hold > 0);
      present(0, nblocks, seen);
      @(posedge clk);
      start_cycle = cycle;
      @(negedge clk);
      scan_start = 1'b0;

      horizon    = (exp_done >= 0) ? exp_done + 40 : exp_result + 60;
      for (int t = 1; t <= horizon; t++) begin
        present(t, nblocks, seen);
        if (src != 0 && hold > 0) swap_pending = (t < exp_result + hold);
        if (kind == KIND_DP_RESET) dp_rst_n = !(t == event_clock || t == event_clock + 1);
        if (kind == KIND_RESTART) scan_start = (t == event_clock);
        @(negedge clk);
      end
      spec_valid = 1'b0;
      scan_start = 1'b0;
      dp_rst_n   = 1'b1;

      if (kind == KIND_DP_RESET) begin
        check(done_count == 0 && clamp_count == 0, $sformatf(
              "case %0d: result after a datapath reset", c));
        check(!sts.scan_busy, $sformatf("case %0d: busy after a datapath reset", c));
        check(int'(sts.tone) == last_tone && int'(scan_disp) == last_disp, $sformatf(
              "case %0d: datapath reset changed the last result", c));
        continue;
      end

      check(done_count == 1, $sformatf("case %0d: %0d scan_done pulses", c, done_count));
      check(done_cycle - start_cycle == exp_done, $sformatf(
            "case %0d: scan_done %0d clocks after the start, expected %0d",
            c,
            done_cycle - start_cycle,
            exp_done
            ));
      check(!sts.scan_busy, $sformatf("case %0d: busy after done", c));
      check(busy_clocks == exp_done - 1, $sformatf(
            "case %0d: busy for %0d clocks, expected %0d", c, busy_clocks, exp_done - 1));
      check(done_disp == exp_disp, $sformatf(
            "case %0d: winner %0d, expected %0d", c, done_disp, exp_disp));
      check(done_tone == exp_tone, $sformatf(
            "case %0d: tone %0d, expected %0d", c, done_tone, exp_tone));

      if (src == 0) begin
        check(clamp_count == exp_over, $sformatf(
              "case %0d: %0d clamp pulses, expected %0d", c, clamp_count, exp_over));
        check(!sts.gen_busy && write_count == 0, $sformatf(
              "case %0d: generator ran with the host as owner", c));
        continue;
      end

      // winner loaded into the generator
      wait (swap_cycle >= 0);
      @(negedge clk);
      check(clamp_count == exp_over, $sformatf(
            "case %0d: %0d clamp pulses, expected %0d", c, clamp_count, exp_over));
      check(int'(sts.disp_used) == exp_disp, $sformatf(
            "case %0d: generator used %0d, expected %0d", c, sts.disp_used, exp_disp));
      check(write_count == 2 * N, $sformatf("case %0d: %0d bank writes", c, write_count));
      begin
        int bad;
        bad = 0;
        for (int pol = 0; pol < 2; pol++) begin
          for (int k = 0; k < N; k++) begin
            if (int'(got_re[pol][k]) != exp_re[k] || int'(got_im[pol][k]) != exp_im[k]) bad++;
          end
        end
        check(bad == 0, $sformatf(
              "case %0d: %0d bank entries differ from the generator model", c, bad));
      end
    end
    $fclose(fd);

    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $error("TEST FAILED (%0d of %0d checks)", errors, checks);
    $finish;
  end

endmodule
