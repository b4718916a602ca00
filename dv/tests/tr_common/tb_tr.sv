// =============================================================================
// tb_tr.sv : timing recovery testbench, replays a schedule against the model
// =============================================================================

module tb_tr;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes of the stimulus and expected words
  // ---------------------------------------------------------------------------
  localparam int DATA_BITS = NPOL * P * 2 * WE;
  localparam int SPEC_BITS = NPOL * N * 2 * WD;
  localparam int SCHED_BITS = 16 + DATA_BITS + SPEC_BITS;
  localparam int OUT_BITS = NPOL * S * 2 * 2 * WE;
  localparam int EXP_BITS = OUT_BITS + 16 + 2 + 32;
  localparam int CFG_BITS = $bits(tr_cfg_t);
  localparam int MAX_CYCLES = 4096;
  localparam int MAX_WORDS = 4096;
  localparam int MAX_CFGS = 64;

  logic [SCHED_BITS-1:0] sched[MAX_CYCLES];
  logic [EXP_BITS-1:0] expect_word[MAX_WORDS];
  logic [CFG_BITS-1:0] cfg_table[MAX_CFGS];

  // Events of the model: drops, tones and periods by clock
  int drop_at[int];
  longint tone_at[int];
  longint period_at[int];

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
  logic                            out_valid;
  ce_t      [NPOL-1:0][S-1:0][1:0] out_data;
  side_t                           out_side;
  satword_t                        out_sat;
  tr_sts_t                         sts;
  acq_ctl_t                        acq;

  // The loop is held, so the NCO runs as preset and the model needs no loop
  assign acq = '0;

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
  int    nwords;
  int    ncfgs;
  int    errors = 0;
  int    checks = 0;

  task automatic load_files();
    int    fd;
    string kind;
    int    t;
    longint value;
    int seed;
    if (!$value$plusargs("builddir=%s", builddir)) $fatal(1, "no +builddir");
    if (!$value$plusargs("seed=%d", seed)) $fatal(1, "no +seed");
    builddir = $sformatf("%s/seed%0d", builddir, seed);
    fd = $fopen({builddir, "/counts.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open counts.txt");
    if ($fscanf(fd, "%d %d %d", ncycles, nwords, ncfgs) != 3) $fatal(1, "bad counts.txt");
    $fclose(fd);
    if (ncycles > MAX_CYCLES || nwords > MAX_WORDS || ncfgs > MAX_CFGS)
      $fatal(1, "schedule too long");
    $readmemh({builddir, "/sched.hex"}, sched, 0, ncycles - 1);
    $readmemh({builddir, "/cfg.hex"}, cfg_table, 0, ncfgs - 1);
    if (nwords > 0) $readmemh({builddir, "/exp_words.hex"}, expect_word, 0, nwords - 1);
    fd = $fopen({builddir, "/exp_events.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open exp_events.txt");
    while ($fscanf(
        fd, "%s %d %d", kind, t, value
    ) == 3) begin
      case (kind)
        "D": drop_at[t] = int'(value);
        "T": tone_at[t] = value;
        "P": period_at[t] = value;
        default: $fatal(1, "bad event %s", kind);
      endcase
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Checks of one clock
  // ---------------------------------------------------------------------------
  int word_index = 0;
  bit debug = 1'b0;

  task automatic check(int t);
    logic [EXP_BITS-1:0] e;
    int                  drop_expect;
    drop_expect = drop_at.exists(t) ? drop_at[t] : 0;
    checks++;
    if (sts.drop !== (drop_expect != 0) || int'(sts.drop_count) != drop_expect) begin
      $error("clock %0d: drop %0b count %0d, expected %0d", t, sts.drop, sts.drop_count,
             drop_expect);
      errors++;
    end

    if (sts.tone_valid !== tone_at.exists(t)) begin
      $error("clock %0d: tone valid %0b, expected %0b", t, sts.tone_valid, tone_at.exists(t));
      errors++;
    end

    if (tone_at.exists(t)) begin
      checks++;
      if (sts.tone !== 32'(tone_at[t])) begin
        $error("clock %0d: tone %08x, expected %08x", t, sts.tone, 32'(tone_at[t]));
        errors++;
      end
    end

    if (period_at.exists(t)) begin
      checks++;
      if (sts.period !== 32'(period_at[t])) begin
        $error("clock %0d: period %08x, expected %08x", t, sts.period, 32'(period_at[t]));
        errors++;
      end
    end

    e = (word_index < nwords) ? expect_word[word_index] : '0;
    if (debug && (out_valid || sts.drop)) begin
      $display("clock %0d: valid %0b drop %0d", t, out_valid, sts.drop_count);
    end
    if (out_valid) begin
      checks++;
      if (word_index >= nwords) begin
        $error("clock %0d: output word beyond the %0d expected", t, nwords);
        errors++;
      end else begin
        if (int'(e[OUT_BITS+18+:32]) != t) begin
          $error("clock %0d: word %0d expected at clock %0d", t, word_index, e[OUT_BITS+18+:32]);
          errors++;
        end
        if (out_data !== e[OUT_BITS-1:0]) begin
          $error("clock %0d: word %0d data differs", t, word_index);
          for (int p = 0; p < NPOL; p++) begin
            for (int s = 0; s < S; s++) begin
              for (int h = 0; h < 2; h++) begin
                if (out_data[p][s][h] !== e[((p*S+s)*2+h)*2*WE+:2*WE]) begin
                  $display("  pol %0d symbol %0d interp %0d: %0d %0d, expected %0d %0d", p, s, h,
                           out_data[p][s][h].re, out_data[p][s][h].im,
                           $signed(e[((p*S+s)*2+h)*2*WE+:WE]), $signed(
                                                                   e[((p*S+s)*2+h)*2*WE+WE+:WE]));
                end
              end
            end
          end
          errors++;
        end
        if (out_sat !== e[OUT_BITS+:16] || out_side !== e[OUT_BITS+16+:2]) begin
          $error("clock %0d: word %0d sat %0d side %0d, expected %0d %0d", t, word_index, out_sat,
                 out_side, e[OUT_BITS+:16], e[OUT_BITS+16+:2]);
          errors++;
        end
      end
      word_index++;
    end else if (word_index < nwords && int'(e[OUT_BITS+18+:32]) == t) begin
      $error("clock %0d: word %0d missing", t, word_index);
      errors++;
      word_index++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Replay
  // ---------------------------------------------------------------------------
  initial begin
    logic [SCHED_BITS-1:0] line;
    load_files();
    debug      = $test$plusargs("debug");
    rst_n      = 1'b0;
    valid      = 1'b0;
    data       = '0;
    side       = '0;
    spec_valid = 1'b0;
    spec       = '0;
    cfg        = cfg_table[0];
    epoch      = 1'b0;

    for (int t = 0; t < ncycles; t++) begin
      @(negedge clk);
      check(t);
      line       = sched[t];
      rst_n      = line[0];
      valid      = line[1];
      side.epoch = line[2];
      side.bank  = line[3];
      epoch      = line[4];
      spec_valid = line[5];
      cfg        = cfg_table[line[15:8]];
      data       = line[16+:DATA_BITS];
      spec       = line[16+DATA_BITS+:SPEC_BITS];
    end

    @(negedge clk);
    check(ncycles);
    if (word_index != nwords) begin
      $error("%0d output words, expected %0d", word_index, nwords);
      errors++;
    end
    if (errors == 0 && checks > 0 && nwords > 0) begin
      $display("TEST PASSED (%0d words, %0d checks)", nwords, checks);
    end else begin
      $error("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
