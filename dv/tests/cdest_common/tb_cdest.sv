// =============================================================================
// tb_cdest.sv : coefficient generator against the reference model
// =============================================================================

module tb_cdest;

  timeunit 1ns; timeprecision 1ps;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  localparam int KIND_RUN = 0;
  localparam int KIND_SOURCE_HOST = 1;
  localparam int KIND_RESET = 2;

  logic                  clk = 1'b0;
  logic                  rst_n;
  cd_cfg_t               cfg;
  logic                  start;
  logic                  bank;
  coef_wr_t [G_COEF-1:0] wr;
  cd_sts_t               sts;

  always #1.5625 clk = ~clk;

  // Scan held idle
  cd_t         [NPOL-1:0][N-1:0] spec = '0;
  logic signed [    15:0]        scan_disp;

  ib_cdest u_dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_cfg         (cfg),
    .i_start       (start),
    .i_bank        (bank),
    .o_wr          (wr),
    .o_sts         (sts),
    .i_dp_rst_n    (1'b1),
    .i_scan_start  (1'b0),
    .i_swap_pending(1'b0),
    .i_spec_valid  (1'b0),
    .i_spec        (spec),
    .o_scan_disp   (scan_disp)
  );

  // ---------------------------------------------------------------------------
  // Bank model and monitors
  // ---------------------------------------------------------------------------
  int                   checks = 0;
  int                   errors = 0;
  int                   cycle = 0;
  int                   last_write_cycle = -1;
  int                   swap_cycle = -1;
  int                   clamp_count = 0;
  int                   write_count = 0;
  logic                 progress;

  logic signed [WF-1:0] got_re                [2][N];
  logic signed [WF-1:0] got_im                [2][N];
  int                   hits                  [2][N];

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
      for (int i = 0; i < G_COEF; i++) begin
        if (wr[i].valid) begin
          check(sts.gen_busy, "write while not busy");
          check(wr[i].bank == !bank, $sformatf(
                "write to bank %0d while bank %0d is active", wr[i].bank, bank));
          check(int'(wr[i].index) < N, "write index out of range");
          if (int'(wr[i].index) < N) begin
            got_re[wr[i].pol][wr[i].index] = wr[i].re;
            got_im[wr[i].pol][wr[i].index] = wr[i].im;
            hits[wr[i].pol][wr[i].index]++;
          end
          last_write_cycle = cycle;
          write_count++;
        end
      end
      if (sts.swap_req) begin
        swap_cycle = cycle;
        check(last_write_cycle == cycle - 1, "swap request is not the clock after the last write");
        bank <= !bank;
      end
      if (sts.clamp) clamp_count++;
    end
  end

  assign progress = sts.gen_busy || start;

  ib_watchdog #(
    .IDLE_CYCLES (20000),
    .TOTAL_CYCLES(400000)
  ) u_watchdog (
    .i_clk     (clk),
    .i_progress(progress)
  );

  // ---------------------------------------------------------------------------
  // Case steps
  // ---------------------------------------------------------------------------
  task automatic clear_bank();
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < N; k++) hits[p][k] = 0;
    end
    write_count      = 0;
    last_write_cycle = -1;
    swap_cycle       = -1;
    clamp_count      = 0;
  endtask

  task automatic set_config(input int disp, input int window, input bit owner);
    cfg           = cd_cfg_t'($urandom());
    cfg.src_gen   = owner;
    cfg.window    = window[0];
    cfg.disp      = 16'(disp);
    cfg.scan_base = 16'($urandom());
    cfg.scan_step = 16'($urandom());
  endtask

  task automatic pulse_start(output int start_cycle);
    @(negedge clk);
    start = 1'b1;
    @(posedge clk);
    start_cycle = cycle;
    @(negedge clk);
    start = 1'b0;
  endtask

  initial begin
    string builddir;
    int    fd;
    int    n_file;
    int    swap_clocks;
    int    n_cases;
    int    seed;

    if (!$value$plusargs("builddir=%s", builddir)) builddir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fd = $fopen({builddir, "/cdest_cases.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/cdest_cases.txt", builddir);
    if ($fscanf(fd, "%d %d %d", n_file, swap_clocks, n_cases) != 3) $fatal(1, "bad header");
    if (n_file != N) $fatal(1, "cases are for N = %0d, build has N = %0d", n_file, N);

    rst_n = 1'b0;
    start = 1'b0;
    bank  = 1'b0;
    set_config(0, 0, 1'b0);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check(!sts.gen_busy && !sts.swap_req && !wr[0].valid, "outputs idle after reset");

    for (int c = 0; c < n_cases; c++) begin
      int kind;
      int disp;
      int window;
      int clamped;
      int used;
      int start_cycle;
      int exp_re      [N];
      int exp_im      [N];

      if ($fscanf(fd, "%d %d %d %d %d", kind, disp, window, clamped, used) != 5)
        $fatal(1, "bad case %0d", c);
      for (int k = 0; k < N; k++) begin
        if ($fscanf(fd, "%d %d", exp_re[k], exp_im[k]) != 2)
          $fatal(1, "bad bank line %0d of case %0d", k, c);
      end

      clear_bank();

      // generator not the owner
      if (kind == KIND_SOURCE_HOST) begin
        set_config(disp, window, 1'b0);
        pulse_start(start_cycle);
        repeat (swap_clocks + 20) begin
          @(posedge clk);
          check(!sts.gen_busy && !sts.swap_req && !sts.clamp,
                "generator ran with the host as owner");
        end
        check(write_count == 0, "writes with the host as owner");
        continue;
      end

      // reset in the middle of a generation, then a clean run
      if (kind == KIND_RESET) begin
        set_config(disp, window, 1'b1);
        pulse_start(start_cycle);
        repeat (swap_clocks / 2) @(posedge clk);
        check(sts.gen_busy, "busy half way through");
        @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        check(!sts.gen_busy && !sts.swap_req && !wr[0].valid, "reset stops the generator");
        check(sts.disp_used == 16'sd0, "reset clears the dispersion in use");
        repeat (swap_clocks) begin
          @(posedge clk);
          check(!sts.gen_busy && !sts.swap_req, "no activity after a reset mid-generation");
        end
        check(swap_cycle < 0, "no swap request from the aborted run");
        clear_bank();
      end

      set_config(disp, window, 1'b1);
      pulse_start(start_cycle);
      @(negedge clk);
      check(sts.gen_busy, "busy the clock after start");

      // a second start while busy is ignored
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;

      wait (swap_cycle >= 0);
      @(negedge clk);
      check(swap_cycle - start_cycle == swap_clocks, $sformatf(
            "case %0d: swap request %0d clocks after start, expected %0d",
            c,
            swap_cycle - start_cycle,
            swap_clocks
            ));
      check(!sts.gen_busy, "busy falls after the swap request");
      check(clamp_count == clamped, $sformatf(
            "case %0d: clamp pulses %0d, expected %0d", c, clamp_count, clamped));
      check(int'(sts.disp_used) == used, $sformatf(
            "case %0d: dispersion used %0d, expected %0d", c, sts.disp_used, used));
      check(write_count == 2 * N, $sformatf(
            "case %0d: %0d writes, expected %0d", c, write_count, 2 * N));
      begin
        int bad;
        bad = 0;
        for (int p = 0; p < 2; p++) begin
          for (int k = 0; k < N; k++) begin
            if (hits[p][k] != 1 || int'(got_re[p][k]) != exp_re[k] || int'(got_im[p][k]) != exp_im[k]) begin
              if (bad < 5)
                $display(
                    "case %0d pol %0d bin %0d: got %0d %0d (%0d writes), expected %0d %0d",
                    c,
                    p,
                    k,
                    got_re[p][k],
                    got_im[p][k],
                    hits[p][k],
                    exp_re[k],
                    exp_im[k]
                );
              bad++;
            end
          end
        end
        check(bad == 0, $sformatf(
              "case %0d (disp %0d, window %0d): %0d bank entries differ", c, disp, window, bad));
      end
      repeat (3) @(posedge clk);
    end
    $fclose(fd);

    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $error("TEST FAILED (%0d of %0d checks)", errors, checks);
    $finish;
  end

endmodule
