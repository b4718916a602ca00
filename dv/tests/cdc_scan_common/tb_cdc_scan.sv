// =============================================================================
// tb_cdc_scan.sv : dispersion scan on the overlap-save spectrum
// =============================================================================

module tb_cdc_scan;

  timeunit 1ns; timeprecision 1ps;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  localparam int WORD_BITS = NPOL * P * 2 * WD;
  localparam int MAX_WORDS = 256;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic                            dp_rst_n = 1'b0;
  logic                            in_valid = 1'b0;
  cd_t         [  NPOL-1:0][P-1:0] in_data = '0;
  cd_cfg_t                         cfg = '0;
  logic                            gen_start = 1'b0;
  logic                            scan_start = 1'b0;
  logic                            bank = 1'b0;
  logic                            swap_pending = 1'b0;
  coef_wr_t    [G_COEF-1:0]        gen_wr;
  cd_sts_t                         sts;
  logic signed [      15:0]        scan_disp;

  logic                            bank_seen;
  logic        [  2*WF-1:0]        rd_data;
  logic                            out_valid;
  ce_t         [  NPOL-1:0][P-1:0] out_data;
  side_t                           out_side;
  logic                            spec_valid;
  cd_t         [  NPOL-1:0][N-1:0] spec;
  side_t                           spec_side;
  logic                            wspec_valid;
  cd_t         [  NPOL-1:0][N-1:0] wspec;
  side_t                           wspec_side;
  logic                            sat_valid           [4];
  satword_t                        sat                 [4];

  always #1.5625 clk = ~clk;

  ib_cdest u_cdest (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_dp_rst_n    (dp_rst_n),
    .i_cfg         (cfg),
    .i_start       (gen_start),
    .i_scan_start  (scan_start),
    .i_bank        (bank),
    .i_swap_pending(swap_pending),
    .i_spec_valid  (spec_valid),
    .i_spec        (spec),
    .o_wr          (gen_wr),
    .o_sts         (sts),
    .o_scan_disp   (scan_disp)
  );

  ib_cdc u_cdc (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_dp_rst_n      (dp_rst_n),
    .i_valid         (in_valid),
    .i_data          (in_data),
    .i_bank          (bank),
    .i_epoch         (1'b0),
    .i_host_wr       ('0),
    .i_gen_wr        (gen_wr),
    .i_src_gen       (cfg.src_gen),
    .i_rd_pol        (1'b0),
    .i_rd_index      ('0),
    .o_rd_data       (rd_data),
    .o_bank_seen     (bank_seen),
    .o_valid         (out_valid),
    .o_data          (out_data),
    .o_side          (out_side),
    .o_spec_valid    (spec_valid),
    .o_spec          (spec),
    .o_spec_side     (spec_side),
    .o_wspec_valid   (wspec_valid),
    .o_wspec         (wspec),
    .o_wspec_side    (wspec_side),
    .o_sat_fft_valid (sat_valid[0]),
    .o_sat_fft       (sat[0]),
    .o_sat_cmul_valid(sat_valid[1]),
    .o_sat_cmul      (sat[1]),
    .o_sat_ifft_valid(sat_valid[2]),
    .o_sat_ifft      (sat[2]),
    .o_sat_ifo_valid (sat_valid[3]),
    .o_sat_ifo       (sat[3])
  );

  // ---------------------------------------------------------------------------
  // Register-side model of the bank tag
  // ---------------------------------------------------------------------------
  // A swap toggles the tag and stays pending until a block with the new tag
  // reaches the multiply, or completes at once while the datapath is in reset.
  int swap_count = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      bank         <= 1'b0;
      swap_pending <= 1'b0;
    end else if (sts.swap_req) begin
      bank         <= !bank;
      swap_pending <= dp_rst_n;
      swap_count++;
    end else if (swap_pending && (!dp_rst_n || (wspec_valid && bank_seen == bank))) begin
      swap_pending <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  int     checks = 0;
  int     errors = 0;
  int     done_count = 0;
  int     done_disp = 0;
  longint done_tone = 0;
  logic   progress;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && sts.scan_done) begin
      done_count++;
      done_disp = int'(scan_disp);
      done_tone = longint'(sts.tone);
    end
  end

  assign progress = in_valid || sts.scan_busy || sts.gen_busy || !dp_rst_n;

  ib_watchdog #(
    .IDLE_CYCLES (20000),
    .TOTAL_CYCLES(2000000)
  ) u_watchdog (
    .i_clk     (clk),
    .i_progress(progress)
  );

  // ---------------------------------------------------------------------------
  // Stream and scan
  // ---------------------------------------------------------------------------
  logic [WORD_BITS-1:0] words    [MAX_WORDS];
  logic                 valid_pat[       ];
  int                   n_words;
  int                   scan_at;

  // Stream every word from the first with the case's gap pattern, and start
  // the scan at a fixed clock, so that each phase sees identical blocks.
  task automatic stream_and_scan(output int disp, output longint tone);
    int w;
    int t;
    done_count = 0;
    w          = 0;
    t          = 0;
    while (w < n_words || t <= scan_at || sts.scan_busy) begin
      @(negedge clk);
      in_valid   = (w < n_words) && valid_pat[t%valid_pat.size()];
      in_data    = (w < n_words) ? words[w] : '0;
      scan_start = (t == scan_at);
      if (in_valid) w++;
      t++;
      if (t > 20 * n_words) $fatal(1, "scan did not end");
    end
    @(negedge clk);
    in_valid   = 1'b0;
    scan_start = 1'b0;
    check(done_count == 1, $sformatf("%0d scan_done pulses", done_count));
    disp = done_disp;
    tone = done_tone;
  endtask

  task automatic datapath_reset();
    @(negedge clk);
    dp_rst_n = 1'b0;
    repeat (4) @(negedge clk);
    dp_rst_n = 1'b1;
  endtask

  initial begin
    string builddir;
    int    fd;
    int    n_file;
    int    n_cases;
    int    base;
    int    step;
    int    count;
    int    blocks;
    int    worst;
    int    nearest;

    if (!$value$plusargs("builddir=%s", builddir)) builddir = ".";
    fd = $fopen({builddir, "/cdc_scan_cases.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/cdc_scan_cases.txt", builddir);
    if ($fscanf(
            fd,
            "%d %d %d %d %d %d %d %d",
            n_file,
            n_cases,
            n_words,
            scan_at,
            base,
            step,
            count,
            blocks
        ) != 8)
      $fatal(1, "bad header");
    if (n_file != N) $fatal(1, "cases are for N = %0d, build has N = %0d", n_file, N);
    if (n_words > MAX_WORDS) $fatal(1, "%0d words exceed the testbench store", n_words);
    worst   = 0;
    nearest = 0;

    for (int c = 0; c < n_cases; c++) begin
      int     link;
      int     bank_disp;
      string  pattern;
      int     disp_a;
      int     disp_b;
      int     disp_c;
      longint tone_a;
      longint tone_b;
      longint tone_c;
      int     best;

      if ($fscanf(fd, "%d %d", link, bank_disp) != 2) $fatal(1, "bad case %0d", c);
      if ($fscanf(fd, "%s", pattern) != 1) $fatal(1, "bad pattern of case %0d", c);
      valid_pat = new[pattern.len()];
      for (int t = 0; t < pattern.len(); t++) valid_pat[t] = (pattern[t] == "1");
      for (int w = 0; w < n_words; w++) begin
        if ($fscanf(fd, "%h", words[w]) != 1) $fatal(1, "bad word %0d of case %0d", w, c);
      end

      cfg             = '0;
      cfg.scan_base   = 16'(base);
      cfg.scan_step   = 16'(step);
      cfg.scan_count  = 8'(count);
      cfg.scan_blocks = 8'(blocks);

      // A: straight after the chip reset, no bank generated
      @(negedge clk);
      rst_n    = 1'b0;
      dp_rst_n = 1'b0;
      repeat (4) @(negedge clk);
      rst_n    = 1'b1;
      dp_rst_n = 1'b1;
      stream_and_scan(disp_a, tone_a);
      check(!sts.gen_busy && swap_count == 0, $sformatf(
            "case %0d: generator ran with the host as owner", c));

      // nearest grid point to the link
      best = 0;
      for (int i = 1; i < count; i++) begin
        int d_i;
        int d_best;
        d_i    = base + i * step;
        d_best = base + best * step;
        if ((d_i - link) * (d_i - link) < (d_best - link) * (d_best - link)) best = i;
      end
      check((disp_a - link) <= step && (link - disp_a) <= step, $sformatf(
            "case %0d: link %0d ps/nm, winner %0d, more than one step of %0d", c, link, disp_a, step
            ));
      if (disp_a == base + best * step) nearest++;
      if ((disp_a - link) > worst) worst = disp_a - link;
      if ((link - disp_a) > worst) worst = link - disp_a;
      $display("case %0d: link %0d ps/nm, winner %0d, nearest grid point %0d, tone %0d", c, link,
               disp_a, base + best * step, tone_a);

      // B: another value in the active bank
      datapath_reset();
      cfg.src_gen = 1'b1;
      cfg.disp    = 16'(bank_disp);
      dp_rst_n    = 1'b0;
      @(negedge clk);
      gen_start = 1'b1;
      @(negedge clk);
      gen_start = 1'b0;
      wait (!sts.gen_busy);
      @(negedge clk);
      check(swap_count == 1 && !swap_pending, $sformatf(
            "case %0d: bank of %0d not swapped in", c, bank_disp));
      check(int'(sts.disp_used) == bank_disp, $sformatf("case %0d: bank holds %0d", c, sts.disp_used
            ));
      dp_rst_n    = 1'b1;
      cfg.src_gen = 1'b0;
      stream_and_scan(disp_b, tone_b);
      check(bank_seen == bank, $sformatf("case %0d: the multiply did not use the generated bank", c
            ));
      check(disp_b == disp_a && tone_b == tone_a, $sformatf(
            "case %0d: with %0d in the bank the scan gave %0d (tone %0d), without %0d (tone %0d)",
            c,
            bank_disp,
            disp_b,
            tone_b,
            disp_a,
            tone_a
            ));

      // C: the generator owns the bank and takes the winner
      datapath_reset();
      cfg.src_gen = 1'b1;
      stream_and_scan(disp_c, tone_c);
      check(disp_c == disp_a && tone_c == tone_a, $sformatf("case %0d: third scan differs", c));
      wait (!sts.gen_busy);
      @(negedge clk);
      check(swap_count == 2, $sformatf("case %0d: the winner was not generated and swapped", c));
      check(int'(sts.disp_used) == disp_a, $sformatf(
            "case %0d: generator used %0d, the scan found %0d", c, sts.disp_used, disp_a));
      cfg.src_gen = 1'b0;
      repeat (4) @(negedge clk);
      swap_count = 0;
    end
    $fclose(fd);
    $display(
        "scan accuracy: %0d of %0d links at the nearest grid point, worst error %0d ps/nm, step %0d",
        nearest, n_cases, worst, step);

    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $error("TEST FAILED (%0d of %0d checks)", errors, checks);
    $finish;
  end

endmodule
