// =============================================================================
// tb_fe_unit.sv : front-end unit test
// =============================================================================

module tb_fe_unit;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  localparam real CLK_PERIOD_NS = 3.125;
  localparam int WORD_BITS = NLANE * P * W_ADC;
  localparam int OUT_BITS = NPOL * P * 2 * WD;
  localparam int MAX_CHECKS = 16;

  logic                            clk = 1'b0;
  logic                            rst_n;
  logic                            adc_valid;
  logic     [WORD_BITS-1:0]        adc_word;
  fe_cfg_t                         cfg_a;
  fe_cfg_t                         cfg_b;
  int                              switch_word;
  int                              in_count;
  logic                            after_switch;
  logic                            out_valid;
  cd_t      [     NPOL-1:0][P-1:0] out_data;
  satword_t                        out_sat;
  fe_sts_t                         out_sts;
  string                           builddir;
  int                              checks;
  int                              errors;
  int                              seed;

  always #(CLK_PERIOD_NS / 2) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Source, settings schedule and unit under test
  // ---------------------------------------------------------------------------
  ib_adc_src u_src (
    .i_clk  (clk),
    .o_valid(adc_valid),
    .o_adc  (adc_word)
  );

  // Word n is presented while in_count is n, so the settings switch on an exact word
  always_ff @(posedge clk) begin
    if (!rst_n) in_count <= 0;
    else if (adc_valid) in_count <= in_count + 1;
  end

  assign after_switch = in_count >= switch_word;

  ib_fe u_dut (
    .i_clk     (clk),
    .i_rst_n   (1'b1),
    .i_dp_rst_n(rst_n),
    .i_valid   (adc_valid),
    .i_adc     (adc_word),
    .i_cfg     (after_switch ? cfg_b : cfg_a),
    .i_epoch   (after_switch),
    .o_valid   (out_valid),
    .o_data    (out_data),
    .o_sat     (out_sat),
    .o_sts     (out_sts)
  );

  ib_watchdog #(
    .IDLE_CYCLES (5000),
    .TOTAL_CYCLES(2000000)
  ) u_watchdog (
    .i_clk     (clk),
    .i_progress(out_valid || !rst_n)
  );

  // ---------------------------------------------------------------------------
  // Expected words and property accumulators
  // ---------------------------------------------------------------------------
  logic  [OUT_BITS-1:0] expected_data  [         $];
  int                   expected_sat   [         $];
  bit                   expected_skip  [         $];
  logic  [OUT_BITS-1:0] recorded_data  [         $];
  int                   recorded_sat   [         $];
  bit                   recording;
  int                   out_count;
  int                   mismatches;

  string                check_kind     [MAX_CHECKS];
  int                   check_index    [MAX_CHECKS];
  int                   check_from     [MAX_CHECKS];
  int                   check_to       [MAX_CHECKS];
  real                  check_expected [MAX_CHECKS];
  real                  check_tolerance[MAX_CHECKS];
  real                  sum_a          [MAX_CHECKS];
  real                  sum_b          [MAX_CHECKS];
  real                  sum_c          [MAX_CHECKS];
  real                  samples        [MAX_CHECKS];
  int                   check_count;

  function automatic real component(int lane, int k);
    cd_t value;
    value = out_data[lane/2][k];
    return (lane % 2 == 0) ? real'(value.re) : real'(value.im);
  endfunction

  task automatic accumulate(int c);
    int index;
    index = check_index[c];
    case (check_kind[c])
      "mean", "rms": begin
        for (int k = 0; k < P; k++) begin
          sum_a[c] += component(index, k);
          sum_b[c] += component(index, k) ** 2;
        end
        samples[c] += P;
      end
      "corr": begin
        for (int k = 0; k < P; k++) begin
          sum_a[c] += component(2 * index, k) * component(2 * index + 1, k);
          sum_b[c] += component(2 * index, k) ** 2;
          sum_c[c] += component(2 * index + 1, k) ** 2;
        end
      end
      "rho_sts": begin
        sum_a[c] += real'($signed(out_sts.rho[index])) / 16384.0;
        samples[c] += 1;
      end
      "dc_sts": begin
        sum_a[c] += real'($signed(out_sts.dc[index])) / 1024.0;
        samples[c] += 1;
      end
      default: $fatal(1, "unknown check %s", check_kind[c]);
    endcase
  endtask

  // A word leaving in the first cycle of reset is dropped by the next unit
  logic rst_n_q = 1'b1;

  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (!rst_n_q && out_valid) begin
      errors++;
      $error("output valid after a cycle in reset");
    end
    if (rst_n && out_valid && recording) begin
      recorded_data.push_back(out_data);
      recorded_sat.push_back(int'(out_sat));
    end else if (rst_n && out_valid) begin
      if (expected_data.size() == 0) begin
        errors++;
        $error("unexpected output word %0d", out_count);
      end else begin
        logic [OUT_BITS-1:0] want;
        int                  want_sat;
        bit                  skip;
        want     = expected_data.pop_front();
        want_sat = expected_sat.pop_front();
        skip     = expected_skip.pop_front();
        if (!skip) checks++;
        if (!skip && (out_data !== want || int'(out_sat) != want_sat)) begin
          errors++;
          mismatches++;
          if (mismatches <= 5) begin
            $error("word %0d: data %s, sat %0d expected %0d", out_count,
                   (out_data === want) ? "matches" : "differs", out_sat, want_sat);
          end
        end
        for (int c = 0; c < check_count; c++) begin
          if (out_count >= check_from[c] && out_count < check_to[c]) accumulate(c);
        end
      end
      out_count++;
    end
  end

  // ---------------------------------------------------------------------------
  // Files
  // ---------------------------------------------------------------------------
  function automatic int open_file(string name);
    int fd;
    fd = $fopen({builddir, "/", name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/%s", builddir, name);
    return fd;
  endfunction

  function automatic fe_cfg_t read_settings(int fd);
    fe_cfg_t     cfg;
    int unsigned value[24];
    for (int i = 0; i < 24; i++) begin
      if ($fscanf(fd, "%d", value[i]) != 1) $fatal(1, "short settings line");
    end
    for (int lane = 0; lane < NLANE; lane++) cfg.skew[lane] = W_SKEW'(value[lane]);
    cfg.dc_freeze  = value[4][0];
    cfg.iq_freeze  = value[5][0];
    cfg.agc_freeze = value[6][0];
    cfg.dc_preset  = value[7][0];
    cfg.iq_preset  = value[8][0];
    cfg.agc_preset = value[9][0];
    cfg.dc_mu      = 4'(value[10]);
    cfg.iq_mu      = 4'(value[11]);
    cfg.agc_mu     = 4'(value[12]);
    cfg.agc_target = 16'(value[13]);
    for (int lane = 0; lane < NLANE; lane++) cfg.dc_init[lane] = 16'(value[14+lane]);
    for (int pol = 0; pol < NPOL; pol++) cfg.iq_init[pol] = 16'(value[18+pol]);
    for (int lane = 0; lane < NLANE; lane++) cfg.agc_init[lane] = 16'(value[20+lane]);
    return cfg;
  endfunction

  // A line "skip 0" stands for a word that is counted but not compared
  task automatic load_expected(string name);
    int                   fd;
    string                text;
    logic  [OUT_BITS-1:0] data;
    int                   sat;
    expected_data.delete();
    expected_sat.delete();
    expected_skip.delete();
    fd = open_file(name);
    while ($fscanf(
        fd, "%s %d", text, sat
    ) == 2) begin
      data = '0;
      if (text != "skip" && $sscanf(text, "%h", data) != 1) $fatal(1, "bad line in %s", name);
      expected_data.push_back(data);
      expected_sat.push_back(sat);
      expected_skip.push_back(text == "skip");
    end
    $fclose(fd);
  endtask

  // The words of the first pass are expected again in the second
  task automatic expect_recorded();
    expected_data.delete();
    expected_sat.delete();
    expected_skip.delete();
    foreach (recorded_data[i]) begin
      expected_data.push_back(recorded_data[i]);
      expected_sat.push_back(recorded_sat[i]);
      expected_skip.push_back(1'b0);
    end
  endtask

  task automatic load_checks(string name);
    int    fd;
    string kind;
    int    index;
    int    from;
    int    to;
    real   expected;
    real   tolerance;
    check_count = 0;
    fd          = open_file(name);
    while ($fscanf(
        fd, "%s %d %d %d %f %f", kind, index, from, to, expected, tolerance
    ) == 6) begin
      check_kind[check_count]      = kind;
      check_index[check_count]     = index;
      check_from[check_count]      = from;
      check_to[check_count]        = to;
      check_expected[check_count]  = expected;
      check_tolerance[check_count] = tolerance;
      sum_a[check_count]           = 0.0;
      sum_b[check_count]           = 0.0;
      sum_c[check_count]           = 0.0;
      samples[check_count]         = 0.0;
      check_count++;
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic reset_unit(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_outputs(int count);
    while (out_count < count) @(posedge clk);
    repeat (LAT_FE + 4) @(posedge clk);
  endtask

  // Loop states after the last word, against the model
  task automatic check_status(string phase);
    int                 fd;
    int unsigned        want  [10];
    logic        [15:0] got   [10];
    string              first;
    fd = open_file({phase, "_sts.txt"});
    if ($fscanf(fd, "%s", first) != 1) $fatal(1, "empty status file");
    if (first == "none") begin
      $fclose(fd);
      return;
    end
    if ($sscanf(first, "%d", want[0]) != 1) $fatal(1, "bad status line");
    for (int i = 1; i < 10; i++) begin
      if ($fscanf(fd, "%d", want[i]) != 1) $fatal(1, "short status line");
    end
    $fclose(fd);
    for (int lane = 0; lane < NLANE; lane++) got[lane] = out_sts.dc[lane];
    for (int pol = 0; pol < NPOL; pol++) got[NLANE+pol] = out_sts.rho[pol];
    for (int lane = 0; lane < NLANE; lane++) got[NLANE+NPOL+lane] = out_sts.gain[lane];
    for (int i = 0; i < 10; i++) begin
      checks++;
      if (got[i] !== 16'(want[i])) begin
        errors++;
        $error("%s: status field %0d is %0h, expected %0h", phase, i, got[i], 16'(want[i]));
      end
    end
  endtask

  task automatic evaluate_checks(string phase);
    for (int c = 0; c < check_count; c++) begin
      real measured;
      case (check_kind[c])
        "mean":  measured = sum_a[c] / samples[c];
        "rms":   measured = $sqrt(sum_b[c] / samples[c]);
        "corr":  measured = sum_a[c] / $sqrt(sum_b[c] * sum_c[c]);
        default: measured = sum_a[c] / samples[c];
      endcase
      checks++;
      if (!(measured >= check_expected[c] - check_tolerance[c]
            && measured <= check_expected[c] + check_tolerance[c])) begin
        errors++;
        $error("%s: %s[%0d] is %f, expected %f within %f", phase, check_kind[c], check_index[c],
               measured, check_expected[c], check_tolerance[c]);
      end else begin
        $display("%s: %s[%0d] = %f (expected %f within %f)", phase, check_kind[c], check_index[c],
                 measured, check_expected[c], check_tolerance[c]);
      end
    end
  endtask

  task automatic set_gaps(string gaps, int gap_a, int gap_b);
    case (gaps)
      "random":   u_src.set_gaps_random(seed, gap_a);
      "periodic": u_src.set_gaps_periodic(gap_a, gap_b);
      default:    u_src.set_gaps_none();
    endcase
  endtask

  task automatic run_phase(string phase);
    int    fd;
    string mode;
    int    reset_at;
    string gaps;
    int    gap_a;
    int    gap_b;
    int    words;
    fd = open_file({phase, "_cfg.txt"});
    if ($fscanf(fd, "%s %d %d %s %d", mode, switch_word, reset_at, gaps, gap_a) != 5)
      $fatal(1, "bad settings");
    if (gaps == "periodic" && $fscanf(fd, "%d", gap_b) != 1) $fatal(1, "bad gap period");
    cfg_a = read_settings(fd);
    cfg_b = read_settings(fd);
    $fclose(fd);
    load_checks({phase, "_checks.txt"});
    load_expected({phase, "_exp0.txt"});
    words      = expected_data.size();
    out_count  = 0;
    mismatches = 0;

    // A repeat phase first records the words without gaps
    if (mode == "repeat") begin
      recorded_data.delete();
      recorded_sat.delete();
      recording = 1'b1;
      u_src.set_gaps_none();
      reset_unit(3);
      u_src.load({builddir, "/", phase, "_adc0.hex"});
      u_src.play();
      while (recorded_data.size() < words) @(posedge clk);
      repeat (LAT_FE + 4) @(posedge clk);
      recording = 1'b0;
      expect_recorded();
    end

    set_gaps(gaps, gap_a, gap_b);
    reset_unit(3);
    u_src.load({builddir, "/", phase, "_adc0.hex"});

    if (reset_at < 0) begin
      u_src.play();
      wait_outputs(words);
    end else begin
      // The source keeps sending through the reset, and those words are dropped
      fork
        u_src.play(reset_at + 12);
      join_none
      while (in_count < reset_at) @(posedge clk);
      rst_n <= 1'b0;
      @(posedge clk);
      while (u_src.busy) @(posedge clk);
      repeat (2) @(posedge clk);
      checks++;
      if (out_count < reset_at - LAT_FE || out_count > reset_at) begin
        errors++;
        $error("%s: %0d words out before the reset, %0d in", phase, out_count, reset_at);
      end
      // The first word of the second segment comes in the first cycle out of reset
      load_expected({phase, "_exp1.txt"});
      words     = expected_data.size();
      out_count = 0;
      u_src.load({builddir, "/", phase, "_adc1.hex"});
      fork
        u_src.play();
      join_none
      @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      checks++;
      if (!(rst_n && adc_valid)) begin
        errors++;
        $error("%s: no word in the first cycle after the reset", phase);
      end
      wait_outputs(words);
    end

    checks++;
    if (out_count != words || expected_data.size() != 0) begin
      errors++;
      $error("%s: %0d words out, %0d expected", phase, out_count, words);
    end
    evaluate_checks(phase);
    check_status(phase);
    $display("%s (%s): %0d words, %0d mismatches", phase, mode, out_count, mismatches);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int    fd;
    string phase;
    rst_n       = 1'b0;
    switch_word = 1 << 30;
    checks      = 0;
    errors      = 0;
    out_count   = 0;
    check_count = 0;
    recording   = 1'b0;
    if (!$value$plusargs("builddir=%s", builddir)) builddir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    fd = open_file("phases.txt");
    while ($fscanf(
        fd, "%s", phase
    ) == 1) begin
      run_phase(phase);
    end
    $fclose(fd);
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $error("TEST FAILED (%0d errors in %0d checks)", errors, checks);
    $finish;
  end

endmodule
