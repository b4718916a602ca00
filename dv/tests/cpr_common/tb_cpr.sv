// =============================================================================
// tb_cpr.sv : carrier phase recovery against the model and true phase
// =============================================================================

module tb_cpr;

  timeunit 1ns; timeprecision 1ps;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int LATENCY = 29;
  localparam int MAX_WORDS = 256;
  localparam int HALF = 16;
  localparam real MIN_RADIUS = 1.171875 * real'(SYM_UNIT);  // grid units, inside the inner ring
  localparam real PI = 3.14159265358979323846;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                     clk = 1'b0;
  logic                                     rst_n;
  logic                                     in_valid;
  csym_t                  [NPOL-1:0][S-1:0] in_data;
  side_t                                    in_side;
  cpr_cfg_t                                 cfg;
  logic                                     epoch;
  logic                                     out_valid;
  csym_t                  [NPOL-1:0][S-1:0] out_data;
  side_t                                    out_side;
  satword_t                                 out_sat;
  cpr_sts_t                                 out_sts;
  ib_cpr_pkg::cpr_phase_t                   out_phase;

  always #1.5625 clk = ~clk;

  ib_cpr u_dut (
    .i_clk     (clk),
    .i_rst_n   (1'b1),
    .i_dp_rst_n(rst_n),
    .i_valid   (in_valid),
    .i_data    (in_data),
    .i_side    (in_side),
    .i_cfg     (cfg),
    .i_epoch   (epoch),
    .o_valid   (out_valid),
    .o_data    (out_data),
    .o_side    (out_side),
    .o_sat     (out_sat),
    .o_sts     (out_sts),
    .o_phase   (out_phase)
  );

  // ---------------------------------------------------------------------------
  // Stimulus and expected words
  // ---------------------------------------------------------------------------
  int    nwords;
  int    word_len;
  real   tol_deg;
  int    continuity;
  int    reset_bypass;
  int    reset_slip;
  int    reset_phase;
  int    reset_epoch;
  int    reset_at;

  int    stim_epoch   [MAX_WORDS];
  int    stim_bypass  [MAX_WORDS];
  int    stim_slip    [MAX_WORDS];
  int    stim_phase   [MAX_WORDS];
  int    stim_re      [MAX_WORDS] [NPOL] [               S];
  int    stim_im      [MAX_WORDS] [NPOL] [               S];
  int    exp_sat      [MAX_WORDS];
  int    exp_slip     [MAX_WORDS] [NPOL];
  int    exp_re       [MAX_WORDS] [NPOL] [               S];
  int    exp_im       [MAX_WORDS] [NPOL] [               S];
  int    exp_phase    [MAX_WORDS] [NPOL] [ib_cpr_pkg::NSEG];
  int    truth_check  [MAX_WORDS] [NPOL] [               S];
  real   truth_deg    [MAX_WORDS] [NPOL] [               S];
  side_t sent_side    [MAX_WORDS];
  int    sent_cycle   [MAX_WORDS];

  string builddir;

  function automatic int open_file(string name);
    int fd;
    fd = $fopen({builddir, "/", name}, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", name);
    end
    return fd;
  endfunction

  task automatic read_int(input int fd, output int value);
    if ($fscanf(fd, "%d", value) != 1) begin
      $fatal(1, "short stimulus file");
    end
  endtask

  task automatic load_files();
    int  fd;
    int  n;
    int  flag;
    real deg;
    fd = open_file("params.txt");
    n = $fscanf(
        fd,
        "%d %d %f %d %d %d %d %d %d",
        nwords,
        word_len,
        tol_deg,
        continuity,
        reset_bypass,
        reset_slip,
        reset_phase,
        reset_epoch,
        reset_at
    );
    if (n != 9 || word_len != S || nwords > MAX_WORDS || nwords < 1) begin
      $fatal(1, "bad parameter file (S = %0d, file %0d)", S, word_len);
    end
    $fclose(fd);

    fd = open_file("stim.txt");
    for (int w = 0; w < nwords; w++) begin
      read_int(fd, stim_epoch[w]);
      read_int(fd, stim_bypass[w]);
      read_int(fd, stim_slip[w]);
      read_int(fd, stim_phase[w]);
      for (int p = 0; p < NPOL; p++) begin
        for (int s = 0; s < S; s++) begin
          read_int(fd, stim_re[w][p][s]);
          read_int(fd, stim_im[w][p][s]);
        end
      end
    end
    $fclose(fd);

    fd = open_file("expect.txt");
    for (int w = 0; w < nwords; w++) begin
      read_int(fd, exp_sat[w]);
      for (int p = 0; p < NPOL; p++) begin
        read_int(fd, exp_slip[w][p]);
      end
      for (int p = 0; p < NPOL; p++) begin
        for (int s = 0; s < S; s++) begin
          read_int(fd, exp_re[w][p][s]);
          read_int(fd, exp_im[w][p][s]);
        end
      end
    end
    $fclose(fd);

    fd = open_file("phase.txt");
    for (int w = 0; w < nwords; w++) begin
      for (int p = 0; p < NPOL; p++) begin
        for (int i = 0; i < ib_cpr_pkg::NSEG; i++) begin
          read_int(fd, exp_phase[w][p][i]);
        end
      end
    end
    $fclose(fd);
    fd = open_file("truth.txt");
    for (int w = 0; w < nwords; w++) begin
      for (int p = 0; p < NPOL; p++) begin
        for (int s = 0; s < S; s++) begin
          n = $fscanf(fd, "%d %f", flag, deg);
          if (n != 2) begin
            $fatal(1, "short truth file");
          end
          truth_check[w][p][s] = flag;
          truth_deg[w][p][s]   = deg;
        end
      end
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int  checks = 0;
  int  errors = 0;
  int  accuracy_checks = 0;
  int  cycle = 0;
  int  received = 0;
  real worst_deg = 0.0;
  real offset_ref          [NPOL];
  bit  offset_set          [NPOL];

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) begin
        $error("%s", what);
      end
    end
  endtask

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real wrap(real value, real period);
    real v;
    v = value + period / 2.0;
    v = v - period * $floor(v / period);
    return v - period / 2.0;
  endfunction

  // Estimate of the design recovered from its input and output symbol
  task automatic check_accuracy(input int w, input int p, input int s);
    int  centre;
    int  cw;
    int  cs;
    real xr;
    real xi;
    real yr;
    real yi;
    real est;
    real err;
    real off;
    real slack;
    centre = w * S + s - HALF;
    if (centre < 0 || truth_check[w][p][s] == 0) return;
    cw = centre / S;
    cs = centre % S;
    xr = real'(stim_re[cw][p][cs]);
    xi = real'(stim_im[cw][p][cs]);
    yr = real'(out_data[p][s].re);
    yi = real'(out_data[p][s].im);
    if ($sqrt(xr * xr + xi * xi) < MIN_RADIUS) return;
    est = ($atan2(xi, xr) - $atan2(yi, yr)) * 180.0 / PI;
    err = wrap(est - truth_deg[w][p][s], 90.0);
    if (magnitude(err) > worst_deg) worst_deg = magnitude(err);
    accuracy_checks++;

    // The output is rounded to half an LSB per part, which turns the estimate
    // read back from it by up to this angle. At a grid unit of 64 that is
    // about 0.5 degree on the inner ring, so it is allowed on top of the bound.
    slack = $asin(0.5 * $sqrt(2.0) / $sqrt(yr * yr + yi * yi)) * 180.0 / PI;
    check(magnitude(err) <= tol_deg + slack, $sformatf(
          "word %0d pol %0d lane %0d: estimate %.3f deg, true %.3f deg, error %.3f",
          w,
          p,
          s,
          est,
          truth_deg[w][p][s],
          err
          ));
    if (continuity != 0) begin
      off = wrap(est - truth_deg[w][p][s], 360.0);
      if (!offset_set[p]) begin
        offset_ref[p] = 90.0 * $floor(off / 90.0 + 0.5);
        offset_set[p] = 1'b1;
      end
      check(magnitude(wrap(off - offset_ref[p], 360.0)) <= tol_deg + slack, $sformatf(
            "word %0d pol %0d lane %0d: unwrapped estimate left its quadrant (%.3f deg)",
            w,
            p,
            s,
            wrap(
                off - offset_ref[p], 360.0
            )
            ));
    end
  endtask

  // Segment-end phases, reported ahead of their word
  int phase_received = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_at > 0 && phase_received > 0 && phase_received < reset_at) begin
        phase_received = reset_at;
      end
    end else if (out_phase.valid) begin
      if (phase_received >= nwords) begin
        check(1'b0, "more phase reports than input words");
      end else begin
        for (int p = 0; p < NPOL; p++) begin
          for (int i = 0; i < ib_cpr_pkg::NSEG; i++) begin
            check(int'(out_phase.phase[p][i]) == exp_phase[phase_received][p][i], $sformatf(
                  "word %0d pol %0d segment %0d: phase %0d, expected %0d",
                  phase_received,
                  p,
                  i,
                  out_phase.phase[p][i],
                  exp_phase[phase_received][p][i]
                  ));
          end
        end
        phase_received++;
      end
    end
  end

  int lost = 0;
  int reset_cycles = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      // Words inside the unit at a reset are lost
      if (reset_at > 0 && received > 0 && received < reset_at) begin
        lost += reset_at - received;
        received = reset_at;
      end
      if (reset_cycles > 0) begin
        check(!out_valid, "output word while in reset");
      end
      reset_cycles++;
    end else begin
      reset_cycles = 0;
      if (!out_valid) begin
        check(out_sts.slip == '0, "slip pulse without a word");
      end else if (received >= nwords) begin
        check(1'b0, "more output words than input words");
      end else begin
        check(cycle - sent_cycle[received] == LATENCY, $sformatf(
              "word %0d: latency %0d", received, cycle - sent_cycle[received]));
        check(out_side == sent_side[received], $sformatf("word %0d: side", received));
        check(int'(out_sat) == exp_sat[received], $sformatf(
              "word %0d: clip count %0d, expected %0d", received, out_sat, exp_sat[received]));
        for (int p = 0; p < NPOL; p++) begin
          check(int'(out_sts.slip[p]) == exp_slip[received][p], $sformatf(
                "word %0d pol %0d: slip %0d, expected %0d",
                received,
                p,
                out_sts.slip[p],
                exp_slip[received][p]
                ));
          for (int s = 0; s < S; s++) begin
            check(
                int'(out_data[p][s].re) == exp_re[received][p][s]
                  && int'(out_data[p][s].im) == exp_im[received][p][s],
                $sformatf(
                "word %0d pol %0d lane %0d: (%0d, %0d), expected (%0d, %0d)",
                received,
                p,
                s,
                out_data[p][s].re,
                out_data[p][s].im,
                exp_re[received][p][s],
                exp_im[received][p][s]
                ));
            check_accuracy(received, p, s);
          end
        end
        received++;
      end
    end
  end

  ib_watchdog #(
    .IDLE_CYCLES (2000),
    .TOTAL_CYCLES(100000)
  ) u_watchdog (
    .i_clk     (clk),
    .i_progress(out_valid || !rst_n)
  );

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  task automatic drive_settings(input int w);
    cfg          = '0;
    cfg.bypass   = stim_bypass[w][0];
    cfg.slip_thr = 8'(stim_slip[w]);
    cfg.phase    = 16'(stim_phase[w]);
  endtask

  task automatic drive_word(input int w);
    for (int p = 0; p < NPOL; p++) begin
      for (int s = 0; s < S; s++) begin
        in_data[p][s].re = W_SYM'(stim_re[w][p][s]);
        in_data[p][s].im = W_SYM'(stim_im[w][p][s]);
      end
    end
    in_side.epoch = stim_epoch[w][0];
    in_side.bank  = 1'($urandom_range(0, 1));
  endtask

  // Seed s runs case (s - 1) mod 5 of the generator unless +case= names one
  string case_names  [5] = '{"static", "track", "seam", "bypass", "reset"};
  string case_name;
  int    seed;
  int    gap_percent;

  task automatic datapath_reset(input int w);
    repeat ($urandom_range(
        0, LATENCY - 1
    )) begin
      @(posedge clk);
      #0.1 in_valid = 1'b0;
    end
    @(posedge clk);
    #0.1 in_valid = 1'b0;
    rst_n = 1'b0;
    drive_settings(w);
    epoch = stim_epoch[w][0];
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("builddir=%s", builddir)) builddir = ".";
    if (!$value$plusargs("case=%s", case_name)) case_name = case_names[(seed-1)%5];
    builddir = {builddir, "/", case_name};
    $display("case %s, seed %0d", case_name, seed);
    void'($urandom(seed));
    load_files();
    gap_percent  = 10 + (seed % 4) * 10;

    rst_n        = 1'b0;
    in_valid     = 1'b0;
    in_data      = '0;
    in_side      = '0;
    cfg          = '0;
    cfg.bypass   = reset_bypass[0];
    cfg.slip_thr = 8'(reset_slip);
    cfg.phase    = 16'(reset_phase);
    epoch        = reset_epoch[0];
    repeat (6) @(posedge clk);
    #0.1 rst_n = 1'b1;

    for (int w = 0; w < nwords; w++) begin
      if (w == reset_at) begin
        datapath_reset(w);
      end

      // gaps, now and then a long run
      while ($urandom_range(
          0, 99
      ) < gap_percent) begin
        @(posedge clk);
        #0.1 in_valid = 1'b0;
        drive_settings(w);
        if ($urandom_range(0, 49) == 0) begin
          repeat ($urandom_range(1, 40)) @(posedge clk);
        end
      end
      @(posedge clk);
      #0.1;
      drive_settings(w);
      drive_word(w);
      in_valid      = 1'b1;
      sent_side[w]  = in_side;
      sent_cycle[w] = cycle;
    end
    @(posedge clk);
    #0.1 in_valid = 1'b0;
    in_data = '0;

    repeat (LATENCY + 10) @(posedge clk);
    check(received == nwords, $sformatf("received %0d of %0d words", received, nwords));
    check(phase_received == nwords, $sformatf(
          "%0d phase reports for %0d words", phase_received, nwords));
    if (reset_at > 0) begin
      $display("reset before word %0d, %0d words lost inside the unit", reset_at, lost);
    end
    if (tol_deg > 0.0) begin
      check(accuracy_checks > nwords, $sformatf("only %0d accuracy checks", accuracy_checks));
      $display("accuracy: %0d centres checked, worst error %.3f deg, bound %.3f deg",
               accuracy_checks, worst_deg, tol_deg);
    end
    $display("%0d checks, %0d errors, %0d words, %0d lost, gaps %0d%%", checks, errors,
             received - lost, lost, gap_percent);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
