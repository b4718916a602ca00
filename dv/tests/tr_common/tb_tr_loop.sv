// =============================================================================
// tb_tr_loop.sv : timing loop testbench, channel replay and figures
// =============================================================================

module tb_tr_loop;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int DATA_BITS = NPOL * P * 2 * WE;
  localparam int SPEC_BITS = NPOL * N * 2 * WD;
  localparam int SCHED_BITS = 16 + DATA_BITS + SPEC_BITS;
  localparam int CFG_BITS = $bits(tr_cfg_t);
  localparam int MAX_CYCLES = 4096;
  localparam int MAX_CFGS = 16;
  localparam int MAX_TX = 4096 * S + 4096;
  localparam int WINDOW_WORDS = 128;
  localparam int OFFSET_LOW = -48;
  localparam int OFFSET_HIGH = 16;
  localparam int SEARCH_WORDS = 8;

  logic [SCHED_BITS-1:0] sched[MAX_CYCLES];
  logic [CFG_BITS-1:0] cfg_table[MAX_CFGS];

  // ---------------------------------------------------------------------------
  // Clock and unit under test
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                            rst_n;
  logic                            valid;
  ce_t      [NPOL-1:0][P-1:0]      data;
  side_t                           side;
  logic                            spec_valid;
  cd_t      [NPOL-1:0][N-1:0]      spec;
  tr_cfg_t                         cfg;
  logic                            epoch;
  acq_ctl_t                        acq;
  logic                            out_valid;
  ce_t      [NPOL-1:0][S-1:0][1:0] out_data;
  side_t                           out_side;
  satword_t                        out_sat;
  tr_sts_t                         sts;

  ib_tr dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_valid     (valid),
      .i_data      (data),
      .i_side      (side),
      .i_spec_valid(spec_valid),
      .i_spec      (spec),
      .i_cfg       (cfg),
      .i_epoch     (epoch),
      .i_acq       (acq),
      .o_valid     (out_valid),
      .o_data      (out_data),
      .o_side      (out_side),
      .o_sat       (out_sat),
      .o_sts       (sts)
  );

  ib_watchdog #(
      .IDLE_CYCLES (0),
      .TOTAL_CYCLES(MAX_CYCLES + 100)
  ) u_watchdog (
      .i_clk     (clk),
      .i_progress(out_valid)
  );

  // ---------------------------------------------------------------------------
  // Files
  // ---------------------------------------------------------------------------
  string builddir;
  int    ncycles;
  int    ncfgs;
  int    nwords;
  int    ntx;
  int    tx_first;
  int    tx_re      [NPOL][];
  int    tx_im      [NPOL][];
  int    errors = 0;
  int    checks = 0;

  task automatic load_files();
    int fd;
    int seed;
    int values[4];
    if (!$value$plusargs("builddir=%s", builddir)) $fatal(1, "no +builddir");
    if (!$value$plusargs("seed=%d", seed)) $fatal(1, "no +seed");
    builddir = $sformatf("%s/seed%0d", builddir, seed);
    fd = $fopen({builddir, "/counts.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open counts.txt");
    if ($fscanf(fd, "%d %d %d", ncycles, ncfgs, nwords) != 3) $fatal(1, "bad counts.txt");
    $fclose(fd);
    if (ncycles > MAX_CYCLES || ncfgs > MAX_CFGS) $fatal(1, "schedule too long");
    $readmemh({builddir, "/sched.hex"}, sched, 0, ncycles - 1);
    $readmemh({builddir, "/cfg.hex"}, cfg_table, 0, ncfgs - 1);

    fd = $fopen({builddir, "/tx.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open tx.txt");
    if ($fscanf(fd, "%d %d", ntx, tx_first) != 2 || ntx > MAX_TX) $fatal(1, "bad tx.txt");
    for (int p = 0; p < NPOL; p++) begin
      tx_re[p] = new[ntx];
      tx_im[p] = new[ntx];
    end
    for (int j = 0; j < ntx; j++) begin
      if ($fscanf(fd, "%d %d %d %d", values[0], values[1], values[2], values[3]) != 4)
        $fatal(1, "short tx.txt");
      tx_re[0][j] = values[0];
      tx_im[0][j] = values[1];
      tx_re[1][j] = values[2];
      tx_im[1][j] = values[3];
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  int          drops = 0;
  logic [31:0] period_at_clock[MAX_CYCLES + 1];
  logic [31:0] period_at_word [             $];
  int          out_re         [          NPOL] [$];
  int          out_im         [          NPOL] [$];
  int          out_words = 0;

  task automatic record(int t);
    drops += int'(sts.drop_count);
    period_at_clock[t] = sts.period;
    if (out_valid) begin
      for (int p = 0; p < NPOL; p++) begin
        for (int s = 0; s < S; s++) begin
          out_re[p].push_back(int'(out_data[p][s][0].re));
          out_im[p].push_back(int'(out_data[p][s][0].im));
        end
      end
      out_words++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Figures
  // ---------------------------------------------------------------------------
  // Correlation sums of the on-time symbols of output words w0 to w1 - 1
  // against the transmitted symbols shifted by off
  task automatic fit_sums(input int w0, input int w1, input int off, output real fit,
                          output real err);
    real cr, ci, ya, aa;
    cr = 0.0;
    ci = 0.0;
    ya = 0.0;
    aa = 0.0;
    for (int p = 0; p < NPOL; p++) begin
      for (int i = w0 * S; i < w1 * S; i++) begin
        int j;
        real yr, yi, ar, ai;
        j = i + off - tx_first;
        if (j < 0 || j >= ntx) continue;
        yr = real'(out_re[p][i]);
        yi = real'(out_im[p][i]);
        ar = real'(tx_re[p][j]);
        ai = real'(tx_im[p][j]);
        cr += yr * ar + yi * ai;
        ci += yi * ar - yr * ai;
        ya += yr * yr + yi * yi;
        aa += ar * ar + ai * ai;
      end
    end
    fit = (aa > 0.0) ? (cr * cr + ci * ci) / aa : 0.0;
    err = ya - fit;
  endtask

  // SNR of a window at the alignment that fits its first words best
  task automatic window_snr(input int w0, input int w1, output real snr_db, output int offset);
    real best;
    real fit;
    real err;
    best   = -1.0;
    offset = 0;
    for (int off = OFFSET_LOW; off <= OFFSET_HIGH; off++) begin
      fit_sums(w0, w0 + SEARCH_WORDS, off, fit, err);
      if (fit > best) begin
        best   = fit;
        offset = off;
      end
    end
    fit_sums(w0, w1, offset, fit, err);
    snr_db = (err > 0.0) ? 10.0 * $log10(fit / err) : 99.0;
  endtask

  task automatic check_snr(int w0, int w1, real limit);
    real snr;
    real worst;
    int  offset;
    int  first_offset;
    int  slips;
    worst = 99.0;
    slips = 0;
    first_offset = 0;
    checks++;
    for (
        int w = w0; w + WINDOW_WORDS <= w1 + 1 && w + WINDOW_WORDS <= out_words; w += WINDOW_WORDS
    ) begin
      window_snr(w, w + WINDOW_WORDS, snr, offset);
      if (w == w0) first_offset = offset;
      else if (offset != first_offset) slips++;
      if (snr < worst) worst = snr;
    end
    $display("FIGURE snr words %0d to %0d: worst window %.2f dB, alignment changes %0d", w0, w1,
             worst, slips);
    if (worst < limit || slips != 0) begin
      $error("symbol SNR %.2f dB below %.1f dB or %0d slips", worst, limit, slips);
      errors++;
    end
  endtask

  task automatic check_settle(int limit_words, real limit);
    int settle;
    int count;
    real snr[$];
    int offset[$];
    count = out_words / WINDOW_WORDS;
    for (int k = 0; k < count; k++) begin
      real s;
      int  o;
      window_snr(k * WINDOW_WORDS, (k + 1) * WINDOW_WORDS, s, o);
      snr.push_back(s);
      offset.push_back(o);
    end
    settle = count;
    for (int k = count - 1; k >= 0; k--) begin
      if (snr[k] < limit || offset[k] != offset[count-1]) break;
      settle = k;
    end
    checks++;
    for (int k = 0; k < count; k++) begin
      $display("FIGURE window %0d (words %0d to %0d): %.2f dB, alignment %0d", k, k * WINDOW_WORDS,
               (k + 1) * WINDOW_WORDS - 1, snr[k], offset[k]);
    end
    $display("FIGURE settled from output word %0d", settle * WINDOW_WORDS);
    if (settle * WINDOW_WORDS > limit_words) begin
      $error("loop settles at word %0d, after %0d", settle * WINDOW_WORDS, limit_words);
      errors++;
    end
  endtask

  task automatic check_mean(int w0, int w1, real target, real tol_ppm);
    real sum;
    real ppm;
    sum = 0.0;
    checks++;
    for (int w = w0; w <= w1; w++) sum += real'(period_at_word[w]);
    ppm = (sum / real'(w1 - w0 + 1) / target - 1.0) * 1.0e6;
    $display("FIGURE mean period words %0d to %0d: %.3f ppm from the channel", w0, w1, ppm);
    if (ppm > tol_ppm || ppm < -tol_ppm) begin
      $error("mean period %.3f ppm from the channel, limit %.1f", ppm, tol_ppm);
      errors++;
    end
  endtask

  task automatic check_period(int t0, int t1, longint value);
    checks++;
    for (int t = t0; t <= t1; t++) begin
      if (period_at_clock[t] !== 32'(value)) begin
        $error("clock %0d: period %08x, expected %08x", t, period_at_clock[t], 32'(value));
        errors++;
        break;
      end
    end
  endtask

  task automatic check_const(int t0, int t1);
    checks++;
    for (int t = t0 + 1; t <= t1; t++) begin
      if (period_at_clock[t] !== period_at_clock[t0]) begin
        $error("clock %0d: period %08x moved while held (%08x)", t, period_at_clock[t],
               period_at_clock[t0]);
        errors++;
        break;
      end
    end
  endtask

  // Period at every input word and the on-time symbols, for plots
  task automatic write_trace();
    int fd;
    fd = $fopen({builddir, "/period.txt"}, "w");
    foreach (period_at_word[w]) $fdisplay(fd, "%0d %0d", w, period_at_word[w]);
    $fclose(fd);
    fd = $fopen({builddir, "/symbols.txt"}, "w");
    foreach (out_re[0][i])
      $fdisplay(fd, "%0d %0d %0d %0d", out_re[0][i], out_im[0][i], out_re[1][i], out_im[1][i]);
    $fclose(fd);
  endtask

  task automatic run_checks();
    int    fd;
    string kind;
    int a, b;
    longint v;
    real x, y;
    fd = $fopen({builddir, "/checks.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open checks.txt");
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      case (kind)
        "NODROP": begin
          checks++;
          $display("FIGURE dropped symbols %0d", drops);
          if (drops != 0) begin
            $error("%0d symbols dropped", drops);
            errors++;
          end
        end
        "SETTLE": begin
          void'($fscanf(fd, "%d %f", a, x));
          check_settle(a, x);
        end
        "SNR": begin
          void'($fscanf(fd, "%d %d %f", a, b, x));
          check_snr(a, b, x);
        end
        "MEAN": begin
          void'($fscanf(fd, "%d %d %f %f", a, b, x, y));
          check_mean(a, b, x, y);
        end
        "PERIOD": begin
          void'($fscanf(fd, "%d %d %d", a, b, v));
          check_period(a, b, v);
        end
        "CONST": begin
          void'($fscanf(fd, "%d %d", a, b));
          check_const(a, b);
        end
        default: $fatal(1, "bad check %s", kind);
      endcase
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Replay
  // ---------------------------------------------------------------------------
  initial begin
    logic [SCHED_BITS-1:0] line;
    load_files();
    rst_n      = 1'b0;
    valid      = 1'b0;
    data       = '0;
    side       = '0;
    spec_valid = 1'b0;
    spec       = '0;
    cfg        = cfg_table[0];
    epoch      = 1'b0;
    acq        = '0;

    for (int t = 0; t < ncycles; t++) begin
      @(negedge clk);
      record(t);
      line        = sched[t];
      rst_n       = line[0];
      valid       = line[1];
      side.epoch  = line[2];
      side.bank   = 1'b0;
      epoch       = line[4];
      spec_valid  = line[5];
      acq.run     = line[6];
      acq.restart = line[7];
      cfg         = cfg_table[line[15:8]];
      data        = line[16+:DATA_BITS];
      spec        = line[16+DATA_BITS+:SPEC_BITS];
      if (rst_n && valid) period_at_word.push_back(sts.period);
    end

    @(negedge clk);
    record(ncycles);
    write_trace();
    run_checks();
    if (errors == 0 && checks > 0 && out_words > 0) begin
      $display("TEST PASSED (%0d words, %0d checks)", out_words, checks);
    end else begin
      $error("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
