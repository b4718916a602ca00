// =============================================================================
// tb_top_gate.sv : full chain on the synthesized netlist
// =============================================================================

module tb_top_gate;

  localparam string TB_NAME = "tb_top_gate";
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam bit RESET_CHECKS = 1'b1;

  `include "ib_top_harness.svh"

  // ---------------------------------------------------------------------------
  // ADC word times
  // ---------------------------------------------------------------------------
  longint adc_cycles[$];

  always @(posedge clk) begin
    if (rst_n && adc_valid === 1'b1) adc_cycles.push_back(cycle);
  end

  // ---------------------------------------------------------------------------
  // Control outputs after the chip reset
  // ---------------------------------------------------------------------------
  // The harness checks tvalid, irq and pready. The netlist starts from unknown
  // register values, so the bus error and the read data are checked here too,
  // on every clock once the reset has ended.
  int unknown_apb = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      if ($isunknown({pslverr, prdata})) begin
        unknown_apb++;
        if (unknown_apb <= 4) begin
          $error("%s: unknown APB output pslverr %b prdata %h", TB_NAME, pslverr, prdata);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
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
        if (bad <= 2) $display("  LLR word %0d differs from the model", index);
      end
      index++;
    end
    $fclose(fd);
    check(bad == 0, $sformatf("%0d of %0d LLR words differ from the model", bad, index));
    $display("%s: %0d LLR words compared, %0d differ", TB_NAME, index, bad);
  endtask

  task automatic dump_llr(string name);
    int out = $fopen(path(name), "w");
    if (out == 0) $fatal(1, "%s: cannot write %s", TB_NAME, path(name));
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
          bits++;
          if (l == 0 || (l < 0) != expected) bad++;
        end
      end
    end
    $fclose(fd);
    check(bits > 0, "no bit to check");
    check(bad == 0, $sformatf("%0d bit errors in %0d bits", bad, bits));
    $display("%s: BER check %0d errors in %0d bits", TB_NAME, bad, bits);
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
    $display("%s: sign-bit LLR SNR %0.2f dB over %0d symbols, floor %0.2f dB", TB_NAME, snr, count,
             minimum);
    check(snr >= minimum, $sformatf("LLR SNR %0.2f dB below %0.2f dB", snr, minimum));
  endtask

  // Lines "llr_word adc_word": the ADC word whose samples gave the last symbol
  task automatic check_latency(string name, int maximum);
    int fd = open_read(name);
    int w;
    int m;
    int lo = 1 << 30;
    int hi = -1;
    while ($fscanf(
        fd, "%d %d\n", w, m
    ) == 2) begin
      int latency;
      if (w >= u_mon.count || m >= adc_cycles.size()) break;
      latency = int'(u_mon.word_cycles[w] - adc_cycles[m]);
      lo      = (latency < lo) ? latency : lo;
      hi      = (latency > hi) ? latency : hi;
    end
    $fclose(fd);
    check(hi >= 0, "no word for the latency");
    $display("%s: ADC word to LLR word latency %0d to %0d clocks, limit %0d", TB_NAME, lo, hi,
             maximum);
    check(lo == hi, $sformatf("latency not fixed, %0d to %0d clocks", lo, hi));
    check(hi <= maximum, $sformatf("latency %0d clocks above %0d", hi, maximum));
  endtask

  // ---------------------------------------------------------------------------
  // Script
  // ---------------------------------------------------------------------------
  // The commands of the top-level testbench but cdc, whose words are taken
  // inside the RTL and have no port in the netlist
  initial begin
    int    fd;
    string command;
    bit    handled;
    string name;
    int    a;
    real   value;

    if (!$value$plusargs("builddir=%s", builddir)) $fatal(1, "%s: +builddir missing", TB_NAME);
    u_adc.idle(1);
    fd = open_read("script.txt");

    while ($fscanf(
        fd, "%s", command
    ) == 1) begin
      case (command)
        "play": begin
          void'($fscanf(fd, "%d\n", a));
          u_adc.play(a);
        end
        "flush": begin
          void'($fscanf(fd, "%d\n", a));
          flush(a);
        end
        "clear": begin
          u_mon.clear();
          adc_cycles.delete();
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
        default: begin
          run_common(fd, command, handled);
          if (!handled) $fatal(1, "%s: unknown command %s", TB_NAME, command);
        end
      endcase
    end
    $fclose(fd);

    checks += u_apb.checks + 1;
    errors += u_apb.errors + u_mon.unknown_words + (unknown_apb > 0);
    if (checks > 0 && errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $error("TEST FAILED: %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
