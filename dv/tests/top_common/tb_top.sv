// =============================================================================
// tb_top.sv : script-driven testbench of the full receive chain
// =============================================================================

module tb_top;

  localparam string TB_NAME = "tb_top";
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam bit RESET_CHECKS = 1'b1;

  `include "ib_top_harness.svh"

  localparam int CDC_BITS = NPOL * P * 2 * WE;

  // ---------------------------------------------------------------------------
  // ADC and CDC word times
  // ---------------------------------------------------------------------------
  longint                adc_cycles[$];
  logic   [CDC_BITS-1:0] cdc_words [$];
  longint                cdc_cycles[$];

  always @(posedge clk) begin
    if (rst_n && adc_valid === 1'b1) adc_cycles.push_back(cycle);
  end

  // Monitor clock of the last play start, and the clocks of the LLR words of
  // a run kept against it
  longint play_cycle = 0;
  longint kept_offsets   [$];

  // The CDC output has no port, so it is taken at the output of the
  // dispersion compensator inside the top level
  always @(posedge clk) begin
    if (rst_n && u_dut.cdc_valid === 1'b1) begin
      cdc_words.push_back(u_dut.cdc_data);
      cdc_cycles.push_back(cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  // Captured words against the model, word for word
  task automatic compare_llr(string name, int count);
    int                  fd = open_read(name);
    logic [LLR_BITS-1:0] word;
    int                  index = 0;
    int                  bad = 0;
    check(u_mon.count == count, $sformatf(
          "%0d LLR words captured, the model gives %0d", u_mon.count, count));
    while (index < count && index < u_mon.count && $fscanf(
        fd, "%h\n", word
    ) == 1) begin
      if (u_mon.words[index] !== word) begin
        bad++;
        if (bad <= 2) begin
          int shown = 0;
          for (int p = 0; p < NPOL; p++) begin
            for (int s = 0; s < S; s++) begin
              for (int b = 0; b < 4; b++) begin
                if (word[W_LLR*(4*(S*p+s)+b)+:W_LLR] !== u_mon.words[index][W_LLR*(4*(S*p+s)+b)+:W_LLR]
                    && shown < 4) begin
                  shown++;
                  $display("  word %0d pol %0d symbol %0d bit %0d: model %0d, design %0d", index, p,
                           s, b, $signed(word[W_LLR*(4*(S*p+s)+b)+:W_LLR]), llr_of(index, p, s, b));
                end
              end
            end
          end
        end
      end
      index++;
    end
    $fclose(fd);
    check(bad == 0, $sformatf("%0d of %0d LLR words differ from the model", bad, index));
    $display("tb_top: %0d LLR words compared, %0d differ", index, bad);
  endtask

  task automatic dump_llr(string name);
    int out = $fopen(path(name), "w");
    if (out == 0) $fatal(1, "tb_top: cannot write %s", path(name));
    foreach (u_mon.words[i]) $fdisplay(out, "%h", u_mon.words[i]);
    $fclose(out);
  endtask

  // Lines "symbol xbits ybits", bit = 1 where the LLR must be negative
  task automatic check_ber(string name);
    int    fd = open_read(name);
    int    m;
    string xb;
    string yb;
    int    bits = 0;
    int    bad = 0;
    while ($fscanf(
        fd, "%d %s %s\n", m, xb, yb
    ) == 3) begin
      int w = m / S;
      int s = m % S;
      if (w >= u_mon.count) break;
      for (int p = 0; p < NPOL; p++) begin
        for (int b = 0; b < 4; b++) begin
          logic signed [W_LLR-1:0] l = llr_of(w, p, s, b);
          bit                      expected = ((p == 0) ? xb[b] : yb[b]) == "1";
          bit                      decided = (l < 0);
          bits++;
          if (l == 0 || decided != expected) begin
            bad++;
            if (bad <= 8)
              $display(
                  "  symbol %0d pol %0d bit %0d: LLR %0d, transmitted %0d", m, p, b, l, expected
              );
          end
        end
      end
    end
    $fclose(fd);
    check(bits > 0, "no bit to check");
    check(bad == 0, $sformatf("%0d bit errors in %0d bits", bad, bits));
    $display("tb_top: BER check %0d errors in %0d bits", bad, bits);
  endtask

  // Lines "symbol l0x l2x l0y l2y" of noiseless sign-bit LLRs
  task automatic check_snr(string name, real minimum);
    int  fd = open_read(name);
    int  m;
    int  ref_llr              [4];
    real signal = 0.0;
    real noise = 0.0;
    int  count = 0;
    real snr;
    while ($fscanf(
        fd, "%d %d %d %d %d\n", m, ref_llr[0], ref_llr[1], ref_llr[2], ref_llr[3]
    ) == 5) begin
      int w = m / S;
      int s = m % S;
      if (w >= u_mon.count) break;
      for (int k = 0; k < 4; k++) begin
        real d = real'(llr_of(w, k / 2, s, 2 * (k % 2))) - real'(ref_llr[k]);
        signal += real'(ref_llr[k]) * real'(ref_llr[k]);
        noise += d * d;
      end
      count++;
    end
    $fclose(fd);
    check(count > 0, "no symbol for the SNR");
    snr = (noise > 0.0) ? 10.0 * $log10(signal / noise) : 99.0;
    $display("tb_top: sign-bit LLR SNR %0.2f dB over %0d symbols, floor %0.2f dB", snr, count,
             minimum);
    check(snr >= minimum, $sformatf("LLR SNR %0.2f dB below %0.2f dB", snr, minimum));
  endtask

  // Lines "llr_word adc_word": the ADC word whose samples gave the last symbol
  task automatic check_latency(string name, int maximum);
    int fd = open_read(name);
    int w;
    int m;
    int first = -1;
    int lo = 1 << 30;
    int hi = -1;
    while ($fscanf(
        fd, "%d %d\n", w, m
    ) == 2) begin
      int latency;
      if (w >= u_mon.count || m >= adc_cycles.size()) break;
      latency = int'(u_mon.word_cycles[w] - adc_cycles[m]);
      if (first < 0) first = latency;
      lo = (latency < lo) ? latency : lo;
      hi = (latency > hi) ? latency : hi;
    end
    $fclose(fd);
    check(hi >= 0, "no word for the latency");
    $display("tb_top: ADC word to LLR word latency %0d to %0d clocks, limit %0d", lo, hi, maximum);
    check(lo == hi, $sformatf("latency not fixed, %0d to %0d clocks", lo, hi));
    check(hi <= maximum, $sformatf("latency %0d clocks above %0d", hi, maximum));
  endtask

  // CDC words against the model, word for word, and their latency from the ADC
  // word of the same index
  task automatic check_cdc(string name, int maximum);
    int                    fd = open_read(name);
    logic   [CDC_BITS-1:0] word;
    int                    index = 0;
    int                    bad = 0;
    longint                lo = 64'h7fff_ffff;
    longint                hi = -1;
    while ($fscanf(
        fd, "%h\n", word
    ) == 1) begin
      if (index < cdc_words.size()) begin
        if (cdc_words[index] !== word) begin
          bad++;
          if (bad <= 2) $display("  CDC word %0d differs from the model", index);
        end
        if (index < adc_cycles.size()) begin
          longint latency = cdc_cycles[index] - adc_cycles[index];
          lo = (latency < lo) ? latency : lo;
          hi = (latency > hi) ? latency : hi;
        end
      end
      index++;
    end
    $fclose(fd);
    check(cdc_words.size() == index, $sformatf(
          "%0d CDC words captured, the model gives %0d", cdc_words.size(), index));
    check(bad == 0, $sformatf("%0d of %0d CDC words differ from the model", bad, index));
    check(hi >= 0, "no CDC word for the latency");
    $display("tb_top: ADC word to CDC output latency %0d to %0d clocks, limit %0d", lo, hi,
             maximum);
    check(lo == hi, $sformatf("CDC latency not fixed, %0d to %0d clocks", lo, hi));
    check(hi <= maximum, $sformatf("CDC latency %0d clocks above %0d", hi, maximum));
  endtask

  // ---------------------------------------------------------------------------
  // Chip reset timed on an LLR word
  // ---------------------------------------------------------------------------
  // Keeps the clock of every captured word against the start of its play, so
  // that a second run of the same script can meet word INDEX again
  task automatic keep_word_times();
    kept_offsets.delete();
    foreach (u_mon.word_cycles[i]) kept_offsets.push_back(u_mon.word_cycles[i] - play_cycle);
    $display("tb_top: %0d LLR word times kept", kept_offsets.size());
  endtask

  // Drives i_rst_n low for CYCLES clocks from the clock in which word INDEX
  // of the kept run is valid, with an ID read held across the reset. The
  // words before it must come at the kept clocks, which shows that the reset
  // met the word.
  task automatic reset_on_word(int index, int cycles);
    longint        due;
    int            high = 0;
    logic   [31:0] rdata;
    bit            slverr;
    int            held;
    bit            completed;
    check(index > 0 && index < kept_offsets.size(), $sformatf(
          "word %0d has no kept time (%0d kept)", index, kept_offsets.size()));
    if (index <= 0 || index >= kept_offsets.size()) return;

    // The valid flop of word INDEX is set at the edge before the one at
    // which the monitor takes the word, and the reset starts at that edge
    due = play_cycle + kept_offsets[index] - 1;
    check(u_mon.cycle < due, $sformatf("word %0d was due before the reset command", index));
    if (u_mon.cycle >= due) return;
    do @(posedge clk); while (u_mon.cycle != due);
    rst_n <= 1'b0;
    fork
      begin
        repeat (cycles) begin
          @(negedge clk);
          if (llr_valid !== 1'b0) high++;
          @(posedge clk);
        end
        rst_n <= 1'b1;
        span_words = 0;
        span_open  = 1'b1;
        @(negedge clk);
        completed = psel && penable && pready === 1'b1;
      end
      begin
        @(posedge clk);
        u_apb.transfer_across_reset(1'b0, A_ID, '0, rdata, slverr, held);
      end
    join

    $display("tb_top: i_rst_n low for %0d clocks from LLR word %0d, o_llr_tvalid high in %0d",
             cycles, index, high);
    check(high == 0, $sformatf(
          "o_llr_tvalid high in %0d of the %0d clocks with i_rst_n low", high, cycles));
    check(u_mon.count == index, $sformatf(
          "%0d LLR words before the reset, word %0d was due in its first clock", u_mon.count, index
          ));
    if (u_mon.count >= index)
      check(u_mon.word_cycles[index-1] - play_cycle == kept_offsets[index-1], $sformatf(
            "LLR word %0d came %0d clocks after the play, %0d in the kept run",
            index - 1,
            u_mon.word_cycles[index-1] - play_cycle,
            kept_offsets[index-1]
            ));
    check(completed, "ID read held across the reset did not complete in the first clock after it");
    check(!slverr && rdata == 32'h4942_5251, $sformatf(
          "ID read held across the reset: 0x%08h error %0d after %0d waits", rdata, slverr, held));
  endtask

  // LLR words from the release of the rstword reset up to the quiet command
  bit span_open = 1'b0;
  int span_words = 0;

  always @(posedge clk) begin
    if (span_open && rst_n && llr_valid !== 1'b0) begin
      span_words++;
      $display("tb_top: o_llr_tvalid %b at cycle %0d after the release", llr_valid, cycle);
    end
  end

  // The datapath stays in reset from the release until ENABLE is written,
  // and no write resets it there, so no word may leave in the span, not even
  // the one that a write resetting the datapath lets through in its first
  // cycle. The span runs on to this command, which the script places after
  // the new enable and before the next play.
  task automatic quiet_span(string name);
    check_id(span_open, {name, ".open"}, "no rstword release to count from");
    span_open = 1'b0;
    $display("tb_top: %0d LLR words from the release of the chip reset to the new play",
             span_words);
    check_id(span_words == 0, name, $sformatf(
             "%0d LLR words left between the release of the chip reset and the new play", span_words
             ));
  endtask

  // ---------------------------------------------------------------------------
  // Script
  // ---------------------------------------------------------------------------
  // The generator writes script.txt, one command a line, and the files that the
  // commands name. Commands run in order and take no time unless they wait:
  //
  //   rst CYCLES               chip reset, with an ID read held across it
  //   load FILE                ADC words for the following plays
  //   prog FILE                register writes, "ADDR DATA" per line
  //   w ADDR DATA              write, no error expected
  //   r ADDR DATA MASK         read and compare under the mask
  //   gap MODE A B             0 none, 1 periodic (A of B), 2 random (seed A,
  //                            duty B ppm), 3 burst (A on, B off)
  //   play COUNT               send COUNT words from the start of the file
  //   playbg COUNT             the same in the background
  //   waitdone                 wait for a background play to end
  //   wait CYCLES              idle clocks
  //   flush CYCLES             wait until no LLR word came for CYCLES clocks
  //   clear                    forget captured LLR words and ADC word times
  //   nollr                    no LLR word captured since the last clear
  //   dump FILE                write the captured words, one a line
  //   llr FILE COUNT           captured words equal the first COUNT of FILE
  //   ber FILE                 hard decisions against transmitted bits
  //   snr FILE MIN             sign-bit LLR SNR against noiseless values
  //   lat FILE MAX             ADC word to LLR word latency, fixed and bounded
  //   cdc FILE MAX             CDC words equal FILE, latency fixed and bounded
  //   keeptimes                keep the clocks of the captured words from the play
  //   rstword INDEX CYCLES     chip reset from the clock of kept word INDEX, during
  //                            a play that repeats the kept one
  //   quiet NAME               no LLR word since the release of the last rstword
  initial begin
    int           fd;
    string        command;
    bit           handled;
    string        name;
    int           a;
    int           b;
    int           c;
    real          value;
    logic  [31:0] data;

    if (!$value$plusargs("builddir=%s", builddir)) $fatal(1, "tb_top: +builddir missing");
    u_adc.idle(1);
    fd = open_read("script.txt");

    while ($fscanf(
        fd, "%s", command
    ) == 1) begin
      case (command)
        "play": begin
          void'($fscanf(fd, "%d\n", a));
          play_cycle = u_mon.cycle;
          u_adc.play(a);
        end
        "playbg": begin
          void'($fscanf(fd, "%d\n", a));
          play_cycle = u_mon.cycle;
          fork
            u_adc.play(a);
          join_none
          @(posedge clk);
        end
        "flush": begin
          void'($fscanf(fd, "%d\n", a));
          flush(a);
        end
        "clear": begin
          u_mon.clear();
          adc_cycles.delete();
          cdc_words.delete();
          cdc_cycles.delete();
        end
        "dump": begin
          void'($fscanf(fd, "%s\n", name));
          dump_llr(name);
        end
        "nollr": begin
          check(u_mon.count == 0, $sformatf("%0d LLR words while none were due", u_mon.count));
        end
        "llr": begin
          void'($fscanf(fd, "%s %d\n", name, a));
          compare_llr(name, a);
        end
        "ber": begin
          void'($fscanf(fd, "%s\n", name));
          check_ber(name);
        end
        "snr": begin
          void'($fscanf(fd, "%s %f\n", name, value));
          check_snr(name, value);
        end
        "lat": begin
          void'($fscanf(fd, "%s %d\n", name, a));
          check_latency(name, a);
        end
        "cdc": begin
          void'($fscanf(fd, "%s %d\n", name, a));
          check_cdc(name, a);
        end
        "keeptimes": begin
          keep_word_times();
        end
        "rstword": begin
          void'($fscanf(fd, "%d %d\n", a, b));
          reset_on_word(a, b);
        end
        "quiet": begin
          void'($fscanf(fd, "%s\n", name));
          quiet_span(name);
        end
        default: begin
          run_common(fd, command, handled);
          if (!handled) $fatal(1, "tb_top: unknown command %s", command);
        end
      endcase
    end
    $fclose(fd);

    checks += u_apb.checks;
    errors += u_apb.errors + u_mon.unknown_words;
    if (checks > 0 && errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $error("TEST FAILED: %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
