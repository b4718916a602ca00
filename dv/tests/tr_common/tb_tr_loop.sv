// =============================================================================
// tb_tr_loop.sv : timing loop testbench, channel replay and figures
// =============================================================================

module tb_tr_loop;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  localparam string TB_NAME = "tb_tr_loop";
  localparam int MAX_CYCLES = 4096;
  localparam int MAX_TX = 4096 * S + 4096;
  localparam int WINDOW_WORDS = 128;
  localparam int OFFSET_LOW = -48;
  localparam int OFFSET_HIGH = 16;
  localparam int SEARCH_WORDS = 8;

  `include "ib_tr_harness.svh"

  // ---------------------------------------------------------------------------
  // Transmitted symbols
  // ---------------------------------------------------------------------------
  int ntx;
  int tx_first;
  int tx_re    [NPOL][];
  int tx_im    [NPOL][];

  task automatic read_script();
    int fd;
    int values[4];
    open_seed_folder();
    read_sizes("counts.txt", {MAX_CYCLES, MAX_CFGS, 0});
    read_schedule(sizes[1]);

    fd = open_read("tx.txt");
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
    worst        = 99.0;
    slips        = 0;
    first_offset = 0;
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
    check(!(worst < limit || slips != 0), $sformatf(
          "symbol SNR %.2f dB below %.1f dB or %0d slips", worst, limit, slips));
  endtask

  task automatic check_settle(int limit_words, real limit);
    int  settle;
    int  count;
    real snr    [$];
    int  offset [$];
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
    for (int k = 0; k < count; k++) begin
      $display("FIGURE window %0d (words %0d to %0d): %.2f dB, alignment %0d", k, k * WINDOW_WORDS,
               (k + 1) * WINDOW_WORDS - 1, snr[k], offset[k]);
    end
    $display("FIGURE settled from output word %0d", settle * WINDOW_WORDS);
    check(settle * WINDOW_WORDS <= limit_words, $sformatf(
          "loop settles at word %0d, after %0d", settle * WINDOW_WORDS, limit_words));
  endtask

  task automatic check_mean(int w0, int w1, real target, real tol_ppm);
    real sum;
    real ppm;
    sum = 0.0;
    for (int w = w0; w <= w1; w++) sum += real'(period_at_word[w]);
    ppm = (sum / real'(w1 - w0 + 1) / target - 1.0) * 1.0e6;
    $display("FIGURE mean period words %0d to %0d: %.3f ppm from the channel", w0, w1, ppm);
    check(!(ppm > tol_ppm || ppm < -tol_ppm), $sformatf(
          "mean period %.3f ppm from the channel, limit %.1f", ppm, tol_ppm));
  endtask

  // RMS deviation of the period from its mean over words w0 to w1
  function automatic real period_spread(int w0, int w1);
    real mean = 0.0;
    real total = 0.0;
    for (int w = w0; w <= w1; w++) mean += real'(period_at_word[w]) / real'(w1 - w0 + 1);
    for (int w = w0; w <= w1; w++) begin
      real deviation = real'(period_at_word[w]) - mean;
      total += deviation * deviation;
    end
    return $sqrt(total / real'(w1 - w0 + 1));
  endfunction

  // Spread of the second range at most ratio times that of the first
  task automatic check_spread(int a0, int a1, int b0, int b1, real ratio);
    real unlocked = period_spread(a0, a1);
    real locked = period_spread(b0, b1);
    $display("FIGURE period spread words %0d to %0d: %.1f, words %0d to %0d: %.1f, ratio %.3f", a0,
             a1, unlocked, b0, b1, locked, locked / unlocked);
    check(unlocked > 0.0 && locked <= ratio * unlocked, $sformatf(
          "period spread %.1f locked, %.1f before, limit ratio %.2f", locked, unlocked, ratio));
  endtask

  // The first clock of the range whose period differs from value, or -1
  function automatic int period_differs(int t0, int t1, logic [31:0] value);
    for (int t = t0; t <= t1; t++) begin
      if (period_at_clock[t] !== value) return t;
    end
    return -1;
  endfunction

  task automatic check_period(int t0, int t1, longint value);
    int t = period_differs(t0, t1, 32'(value));
    check(t < 0, (t < 0) ? "" : $sformatf(
          "clock %0d: period %08x, expected %08x", t, period_at_clock[t], 32'(value)));
  endtask

  task automatic check_const(int t0, int t1);
    int t = period_differs(t0 + 1, t1, period_at_clock[t0]);
    check(
        t < 0, (t < 0) ? "" : $sformatf(
        "clock %0d: period %08x moved while held (%08x)", t, period_at_clock[t], period_at_clock[t0]
        ));
  endtask

  // Period at every input word and the on-time symbols, for plots
  task automatic write_trace();
    int fd;
    fd = $fopen(path("period.txt"), "w");
    foreach (period_at_word[w]) $fdisplay(fd, "%0d %0d", w, period_at_word[w]);
    $fclose(fd);
    fd = $fopen(path("symbols.txt"), "w");
    for (int i = 0; i < out_re[0].size(); i++) begin
      $fdisplay(fd, "%0d %0d %0d %0d", out_re[0][i], out_im[0][i], out_re[1][i], out_im[1][i]);
    end
    $fclose(fd);
  endtask

  task automatic check_totals();
    int    fd;
    string kind;
    int a, b;
    longint v;
    real x, y;
    write_trace();
    fd = open_read("checks.txt");
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      case (kind)
        "NODROP": begin
          $display("FIGURE dropped symbols %0d", drops);
          check(drops == 0, $sformatf("%0d symbols dropped", drops));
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
        "SPREAD": begin
          int c, d;
          void'($fscanf(fd, "%d %d %d %d %f", a, b, c, d, x));
          check_spread(a, b, c, d, x);
        end
        default: $fatal(1, "bad check %s", kind);
      endcase
    end
    $fclose(fd);
    if (out_words == 0) fail("no output word");
    $display("%s: %0d output words", TB_NAME, out_words);
  endtask

  // The period is kept at every word taken, from the schedule of the clock
  task automatic check_cycle(int t);
    record(t);
    if (t < n_cycles && sched[t][0] && sched[t][1]) period_at_word.push_back(sts.period);
  endtask

  initial replay();

endmodule
