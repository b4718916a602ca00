// =============================================================================
// tb_top_adapt.sv : full chain with the loops adapting, through the ports
// =============================================================================

module tb_top_adapt;

  localparam string TB_NAME = "tb_top_adapt";
  localparam int WATCHDOG_CYCLES = 4000000;
  localparam bit RESET_CHECKS = 1'b1;

  `include "ib_top_harness.svh"

  localparam int SNAP_LEN = 4 * EQ_TAPS;
  localparam real TAP_ONE = real'(1 << (W_TAP - 2));
  localparam real INNER_PER_LEVEL = 14.0;  // inner-bit LLR per level at DM_SCALE 0x3800
  localparam real ES_16QAM = 10.0;

  // ---------------------------------------------------------------------------
  // Demapper-input symbols from the LLRs
  // ---------------------------------------------------------------------------
  function automatic real component(int index, int p, int s, int dim);
    real mag = 2.0 + real'(llr_of(index, p, s, 2 * dim + 1)) / INNER_PER_LEVEL;
    return (llr_of(index, p, s, 2 * dim) < 0) ? mag : -mag;
  endfunction

  function automatic real slice(real v);
    real l = 2.0 * $floor(v / 2.0) + 1.0;
    return (l > 3.0) ? 3.0 : (l < -3.0) ? -3.0 : l;
  endfunction

  // Decision-directed SNR over captured words first to last, one polarization
  function automatic real word_snr(int p, int first, int last);
    real pw = 0.0;
    real err = 0.0;
    real gain;
    int  count = 0;
    for (int w = first; w <= last && w < u_mon.count; w++) begin
      for (int s = 0; s < S; s++) begin
        real xr = component(w, p, s, 0);
        real xi = component(w, p, s, 1);
        pw += xr * xr + xi * xi;
        count++;
      end
    end
    if (count == 0 || pw == 0.0) return -99.0;
    gain = $sqrt(ES_16QAM * count / pw);
    for (int w = first; w <= last && w < u_mon.count; w++) begin
      for (int s = 0; s < S; s++) begin
        real xr = gain * component(w, p, s, 0);
        real xi = gain * component(w, p, s, 1);
        err += (xr - slice(xr)) ** 2 + (xi - slice(xi)) ** 2;
      end
    end
    return (err > 0.0) ? 10.0 * $log10(ES_16QAM * count / err) : 99.0;
  endfunction

  task automatic check_snr(int first, int last, real minimum);
    check(u_mon.count > last, $sformatf("%0d LLR words captured, %0d needed", u_mon.count, last + 1
          ));
    for (int p = 0; p < NPOL; p++) begin
      real snr = word_snr(p, first, last);
      $display("tb_top_adapt: pol %0d SNR %0.2f dB over LLR words %0d to %0d, bound %0.2f dB", p,
               snr, first, last, minimum);
      check(snr >= minimum, $sformatf("pol %0d SNR %0.2f dB below %0.2f dB", p, snr, minimum));
    end
  endtask

  // First word at which two windows in a row of both polarizations are within
  // 0.5 dB of the final SNR (the mean of the last quarter of windows)
  task automatic check_convergence(int window, int last, int maximum);
    int  count = (last + 1) / window;
    real trace                       [$];
    real final_db = 0.0;
    int  tail = 0;
    int  first;
    for (int i = 0; i < count; i++) begin
      real a = word_snr(0, i * window, (i + 1) * window - 1);
      real b = word_snr(1, i * window, (i + 1) * window - 1);
      trace.push_back((a < b) ? a : b);
    end
    for (int i = count - count / 4; i < count; i++) begin
      final_db += trace[i];
      tail++;
    end
    final_db = final_db / ((tail > 0) ? tail : 1);
    first    = count;
    for (int i = 0; i + 1 < count && first == count; i++) begin
      if (trace[i] >= final_db - 0.5 && trace[i+1] >= final_db - 0.5) first = i;
    end
    $display("tb_top_adapt: converged at LLR word %0d to %0.2f dB, bound %0d words",
             first * window, final_db, maximum);
    check(count > 4, "too few words for the convergence time");
    check(first * window <= maximum, $sformatf(
          "convergence after %0d words, bound %0d", first * window, maximum));
  endtask

  // ---------------------------------------------------------------------------
  // Tap snapshot
  // ---------------------------------------------------------------------------
  logic signed [15:0] snap_re         [SNAP_LEN];
  logic signed [15:0] snap_im         [SNAP_LEN];
  logic signed [15:0] prev_re         [SNAP_LEN];
  logic signed [15:0] prev_im         [SNAP_LEN];
  int                 snaps = 0;
  int                 leak_steps = -1;

  // TAKE, then two read passes of every entry; both must agree
  task automatic take_snapshot();
    logic [31:0] data;
    int          differ = 0;
    prev_re = snap_re;
    prev_im = snap_im;
    u_apb.write(A_EQ_SNAP_CTRL, 32'h1);
    u_apb.write(A_EQ_SNAP_INDEX, 32'h0);
    for (int i = 0; i < SNAP_LEN; i++) begin
      u_apb.read(A_EQ_SNAP_DATA, data);
      snap_re[i] = data[15:0];
      snap_im[i] = data[31:16];
    end
    u_apb.write(A_EQ_SNAP_INDEX, 32'h0);
    for (int i = 0; i < SNAP_LEN; i++) begin
      u_apb.read(A_EQ_SNAP_DATA, data);
      if (data !== {snap_im[i], snap_re[i]}) differ++;
    end
    snaps++;
    $display("tb_top_adapt: snapshot %0d at cycle %0d, LLR word %0d", snaps, cycle, u_mon.count);
    check(differ == 0, $sformatf(
          "snapshot %0d: %0d entries changed between two read passes", snaps, differ));
  endtask

  function automatic int centre_index(int f);
    return f * EQ_TAPS + (EQ_TAPS - 1) / 2;
  endfunction

  task automatic check_spike();
    int bad = 0;
    for (int i = 0; i < SNAP_LEN; i++) begin
      logic signed [15:0] want = (i == centre_index(
          0
      ) || i == centre_index(
          3
      )) ? 16'sh4000 : 16'sh0;
      if (snap_re[i] !== want || snap_im[i] !== 16'sh0) bad++;
    end
    check(bad == 0, $sformatf(
          "snapshot after release: %0d entries differ from the centre spike", bad));
  endtask

  task automatic check_moved();
    int moved = 0;
    for (int i = 0; i < SNAP_LEN; i++)
      if (snap_re[i] !== prev_re[i] || snap_im[i] !== prev_im[i]) moved++;
    $display("tb_top_adapt: %0d entries moved since the previous snapshot", moved);
    check(moved > 0, "taps did not move between two snapshots while adapting");
  endtask

  task automatic check_same();
    int moved = 0;
    for (int i = 0; i < SNAP_LEN; i++)
      if (snap_re[i] !== prev_re[i] || snap_im[i] !== prev_im[i]) moved++;
    check(moved == 0, $sformatf("%0d entries moved between two snapshots while frozen", moved));
  endtask

  // Sum of the squared taps of all four filters, 1.0 per unit tap
  task automatic check_energy(real maximum);
    real energy = 0.0;
    for (int i = 0; i < SNAP_LEN; i++) begin
      energy += (real'(snap_re[i]) ** 2 + real'(snap_im[i]) ** 2) / (TAP_ONE * TAP_ONE);
    end
    $display("tb_top_adapt: snapshot tap energy %0.4f, at most %0.4f", energy, maximum);
    check(energy <= maximum, $sformatf("tap energy %0.4f above %0.4f", energy, maximum));
  endtask

  // Largest row correlation over the lags -L to L, as the singularity check
  // forms it, so that a Y row copying the X row at a delay counts too
  task automatic check_rows(real maximum);
    real ex = 0.0;
    real ey = 0.0;
    real corr = 0.0;
    int  half = (EQ_TAPS - 1) / 2;
    for (int i = 0; i < 2 * EQ_TAPS; i++) begin
      ex += real'(snap_re[i]) * real'(snap_re[i]) + real'(snap_im[i]) * real'(snap_im[i]);
      ey += real'(snap_re[i+2*EQ_TAPS]) * real'(snap_re[i+2*EQ_TAPS]) +
            real'(snap_im[i+2*EQ_TAPS]) * real'(snap_im[i+2*EQ_TAPS]);
    end
    for (int lag = -half; lag <= half; lag++) begin
      real cr = 0.0;
      real ci = 0.0;
      for (int f = 0; f < 2; f++) begin
        for (int t = 0; t < EQ_TAPS; t++) begin
          int  u = t + lag;
          real xr;
          real xi;
          real yr;
          real yi;
          if (u < 0 || u >= EQ_TAPS) continue;
          xr = real'(snap_re[f*EQ_TAPS+t]);
          xi = real'(snap_im[f*EQ_TAPS+t]);
          yr = real'(snap_re[(f+2)*EQ_TAPS+u]);
          yi = real'(snap_im[(f+2)*EQ_TAPS+u]);
          cr += xr * yr + xi * yi;
          ci += xi * yr - xr * yi;
        end
      end
      if (ex * ey > 0.0 && (cr * cr + ci * ci) / (ex * ey) > corr)
        corr = (cr * cr + ci * ci) / (ex * ey);
    end
    if (ex * ey <= 0.0) corr = 1.0;
    $display("tb_top_adapt: snapshot row correlation %0.4f, largest over lags", corr);
    check(corr <= maximum, $sformatf("rows correlated %0.4f, at most %0.4f", corr, maximum));
  endtask

  // Snapshot against the model's taps, entry by entry
  task automatic check_file(string name);
    int fd = open_read(name);
    int a;
    int b;
    int bad = 0;
    for (int i = 0; i < SNAP_LEN; i++) begin
      if ($fscanf(fd, "%d %d\n", a, b) != 2) $fatal(1, "tb_top_adapt: %s short", name);
      if (snap_re[i] != 16'(a) || snap_im[i] != 16'(b)) begin
        bad++;
        if (bad <= 4)
          $display(
              "  filter %0d tap %0d: design %0d %0d, model %0d %0d",
              i / EQ_TAPS,
              i % EQ_TAPS,
              snap_re[i],
              snap_im[i],
              a,
              b
          );
      end
    end
    $fclose(fd);
    check(bad == 0, $sformatf(
          "snapshot %0d: %0d of %0d entries differ from the model", snaps, bad, SNAP_LEN));
  endtask

  // The snapshot is the window after j leak-only updates, one j for every tap.
  // Mode 0: j is 0; 1: j at least the previous j; 2: j above the previous j.
  task automatic check_leak(int shift, string name, int mode);
    int                 fd = open_read(name);
    int                 a;
    int                 b;
    logic signed [15:0] w_re                 [SNAP_LEN];
    logic signed [15:0] w_im                 [SNAP_LEN];
    int                 found = -1;
    for (int i = 0; i < SNAP_LEN; i++) begin
      if ($fscanf(fd, "%d %d\n", a, b) != 2) $fatal(1, "tb_top_adapt: %s short", name);
      w_re[i] = a;
      w_im[i] = b;
    end
    $fclose(fd);
    for (int j = 0; j <= 8000 && found < 0; j++) begin
      bit same = 1'b1;
      for (int i = 0; i < SNAP_LEN && same; i++)
      same = (w_re[i] == snap_re[i]) && (w_im[i] == snap_im[i]);
      if (same) found = j;
      for (int i = 0; i < SNAP_LEN; i++) begin
        w_re[i] = w_re[i] - ((w_re[i] < 0) ? -((-w_re[i]) >>> shift) : (w_re[i] >>> shift));
        w_im[i] = w_im[i] - ((w_im[i] < 0) ? -((-w_im[i]) >>> shift) : (w_im[i] >>> shift));
      end
    end
    $display("tb_top_adapt: snapshot %0d is the window after %0d leak steps", snaps, found);
    check(found >= 0, $sformatf("snapshot %0d is not one update of the leak-only decay", snaps));
    case (mode)
      0: check(found == 0, $sformatf("frozen snapshot after %0d steps", found));
      1:
      check(found >= leak_steps, $sformatf(
            "snapshot went back from %0d to %0d steps", leak_steps, found));
      default:
      check(found > leak_steps, $sformatf(
            "no update between snapshots: %0d then %0d steps", leak_steps, found));
    endcase
    leak_steps = found;
  endtask

  // ---------------------------------------------------------------------------
  // Other commands
  // ---------------------------------------------------------------------------
  task automatic check_range(logic [AW-1:0] addr, longint minimum, longint maximum);
    logic [31:0] data;
    u_apb.read(addr, data);
    $display("tb_top_adapt: register 0x%03h = %0d, expected %0d to %0d", addr, data, minimum,
             maximum);
    check(longint'(data) >= minimum && longint'(data) <= maximum, $sformatf(
          "register 0x%03h = %0d outside %0d to %0d", addr, data, minimum, maximum));
  endtask

  // TR_PERIOD_RD carries the proportional term of each word, so the mean of
  // reads spread over many words is compared
  task automatic check_period(longint expected, int ppm);
    logic [31:0] data;
    real         sum = 0.0;
    real         error_ppm;
    for (int i = 0; i < 64; i++) begin
      u_apb.read(A_TR_PERIOD_RD, data);
      sum += real'(data);
      repeat (29) @(posedge clk);
    end
    error_ppm = (sum / 64.0 - real'(expected)) / real'(expected) * 1.0e6;
    $display("tb_top_adapt: mean loop period %0.1f ppm from the channel's", error_ppm);
    check(error_ppm <= ppm && error_ppm >= -ppm, $sformatf("loop period %0.1f ppm off", error_ppm));
  endtask

  // ---------------------------------------------------------------------------
  // Script
  // ---------------------------------------------------------------------------
  // The generator writes script.txt, one command a line:
  //
  //   rst CYCLES               chip reset, with an ID read held across it
  //   load FILE                ADC words for the following plays
  //   prog FILE                register writes, "ADDR DATA" per line
  //   w ADDR DATA              write, no error expected
  //   werr ADDR DATA           write answered with PSLVERR
  //   r ADDR DATA MASK         read and compare under the mask
  //   show ADDR                read and print, for the log
  //   gap MODE A B             0 none, 1 periodic, 2 random (seed, ppm), 3 burst
  //   playbg COUNT             send COUNT words in the background
  //   waitdone                 wait for the background play to end
  //   wait CYCLES              idle clocks
  //   waitllr COUNT            wait until COUNT LLR words are captured
  //   flush CYCLES             wait until no LLR word came for CYCLES clocks
  //   clear                    forget captured LLR words
  //   nollr                    no LLR word captured since the last clear
  //   symsnr FIRST LAST MIN    SNR of the demapper-input symbols at least MIN
  //   conv WINDOW LAST MAX     convergence within MAX words
  //   period EXPECTED PPM      mean TR_PERIOD_RD within PPM of EXPECTED
  //   snap                     snapshot, read twice
  //   snapne                   snapshot differs from the previous one
  //   snapeq                   snapshot equals the previous one
  //   snapenergy MAX           tap energy of the snapshot at most MAX
  //   rrange ADDR MIN MAX      register value, unsigned, within MIN to MAX
  //   snapspike                snapshot is the centre spike
  //   snaprows MAX             row correlation of the snapshot at most MAX
  //   snapleak SHIFT FILE MODE snapshot is the window after j leak steps
  //   snapfile FILE            snapshot equals the taps of the file
  initial begin
    int    fd;
    string command;
    bit    handled;
    string name;
    int    a;
    int    b;
    int    c;
    real   value;

    if (!$value$plusargs("builddir=%s", builddir)) $fatal(1, "tb_top_adapt: +builddir missing");
    u_adc.idle(1);
    fd = open_read("script.txt");

    while ($fscanf(
        fd, "%s", command
    ) == 1) begin
      case (command)
        "werr": begin
          void'($fscanf(fd, "%h %h\n", a, b));
          u_apb.write_error(AW'(a), b, 4'hF, "into logic in reset");
        end
        "show": begin
          logic [31:0] data;
          void'($fscanf(fd, "%h\n", a));
          u_apb.read(AW'(a), data);
          $display("tb_top_adapt: register 0x%03h = 0x%08h", a, data);
        end
        "playbg": begin
          void'($fscanf(fd, "%d\n", a));
          fork
            u_adc.play(a);
          join_none
          @(posedge clk);
        end
        "waitllr": begin
          void'($fscanf(fd, "%d\n", a));
          u_mon.wait_words(a);
        end
        "flush": begin
          void'($fscanf(fd, "%d\n", a));
          flush(a);
        end
        "clear": u_mon.clear();
        "nollr":
        check(u_mon.count == 0, $sformatf("%0d LLR words while none were due", u_mon.count));
        "symsnr": begin
          void'($fscanf(fd, "%d %d %f\n", a, b, value));
          check_snr(a, b, value);
        end
        "conv": begin
          void'($fscanf(fd, "%d %d %d\n", a, b, c));
          check_convergence(a, b, c);
        end
        "period": begin
          longint expected;
          void'($fscanf(fd, "%d %d\n", expected, a));
          check_period(expected, a);
        end
        "snap": take_snapshot();
        "snapne": check_moved();
        "snapeq": check_same();
        "snapenergy": begin
          void'($fscanf(fd, "%f\n", value));
          check_energy(value);
        end
        "rrange": begin
          longint low;
          longint high;
          void'($fscanf(fd, "%h %d %d\n", a, low, high));
          check_range(AW'(a), low, high);
        end
        "snapspike": check_spike();
        "snaprows": begin
          void'($fscanf(fd, "%f\n", value));
          check_rows(value);
        end
        "snapfile": begin
          void'($fscanf(fd, "%s\n", name));
          check_file(name);
        end
        "snapleak": begin
          void'($fscanf(fd, "%d %s %d\n", a, name, b));
          check_leak(a, name, b);
        end
        default: begin
          run_common(fd, command, handled);
          if (!handled) $fatal(1, "tb_top_adapt: unknown command %s", command);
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
