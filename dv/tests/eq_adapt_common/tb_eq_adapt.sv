// =============================================================================
// tb_eq_adapt.sv : equalizer adaptation against the clock-exact model
// =============================================================================

`define IB_SYM_EQ

module tb_eq_adapt;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  localparam string TB_NAME = "tb_eq_adapt";
  localparam int MAX_CYCLES = 9000;
  localparam bit FEED_WORDS = 1'b0;
  localparam int MAX_CHK = 32;
  localparam int MAX_FIELDS = 16;
  localparam real TAP_ONE = real'(1 << (W_TAP - 2));
  localparam real SYM_ONE = real'(SYM_UNIT);

  `include "ib_sym_harness.svh"

  // ---------------------------------------------------------------------------
  // Schedule and expected values
  // ---------------------------------------------------------------------------
  typedef struct {
    bit rst_n;
    bit valid;
    bit side_epoch;
    bit side_bank;
    bit epoch;
    int cfg;
    int win;
    bit restart;
    bit run;
    bit lock_loss;
  } ctrl_t;

  typedef struct {
    bit          valid;
    bit          epoch;
    bit          bank;
    int          sat;
    int          mode;
    bit          singular;
    bit          cma_met;
    int unsigned err_pow[NPOL];
    int unsigned sig_pow[NPOL];
    bit          sep;
  } sts_t;

  ctrl_t                 step_mem       [MAX_CYCLES];
  sts_t                  sts_mem        [MAX_CYCLES];
  logic    [W_TABLE-1:0] taps_mem       [MAX_CYCLES];
  logic    [  W_OUT-1:0] out_mem        [MAX_CYCLES];
  eq_cfg_t               cfg_mem        [ MAX_TABLE];
  string                 check_mem      [   MAX_CHK];
  int                    n_cfg;
  int                    n_check;

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int                    tap_errors = 0;
  int                    out_errors = 0;
  int                    sts_errors = 0;

  // Only the first few differences of each kind are printed
  function automatic bit quiet(ref int count);
    count++;
    return count > 5;
  endfunction

  // ---------------------------------------------------------------------------
  // Design outputs kept for the scenario checks
  // ---------------------------------------------------------------------------
  eq_taps_t                   seen_taps [MAX_CYCLES];
  bit                         seen_valid[MAX_CYCLES];
  bit                         seen_sing [MAX_CYCLES];
  bit                         seen_met  [MAX_CYCLES];
  bit                         seen_sep  [MAX_CYCLES];
  int                         seen_mode [MAX_CYCLES];
  csym_t    [NPOL-1:0][S-1:0] seen_data [MAX_CYCLES];

  function automatic real tap_re(eq_taps_t w, int f, int t);
    return real'($signed(w[f][t][0])) / TAP_ONE;
  endfunction

  function automatic real tap_im(eq_taps_t w, int f, int t);
    return real'($signed(w[f][t][1])) / TAP_ONE;
  endfunction

  function automatic real energy(eq_taps_t w);
    real e = 0.0;
    for (int f = 0; f < 4; f++) begin
      for (int t = 0; t < EQ_TAPS; t++) begin
        e += tap_re(w, f, t) ** 2 + tap_im(w, f, t) ** 2;
      end
    end
    return e;
  endfunction

  // Squared normalized cross-correlation of the X and Y rows
  function automatic real row_corr(eq_taps_t w);
    real cr = 0.0;
    real ci = 0.0;
    real ex = 0.0;
    real ey = 0.0;
    for (int i = 0; i < 2; i++) begin
      for (int t = 0; t < EQ_TAPS; t++) begin
        real xr = tap_re(w, i, t);
        real xi = tap_im(w, i, t);
        real yr = tap_re(w, 2 + i, t);
        real yi = tap_im(w, 2 + i, t);
        cr += xr * yr + xi * yi;
        ci += xi * yr - xr * yi;
        ex += xr * xr + xi * xi;
        ey += yr * yr + yi * yi;
      end
    end
    return (ex * ey > 0.0) ? (cr * cr + ci * ci) / (ex * ey) : 0.0;
  endfunction

  function automatic real slice(real v);
    real l = 2.0 * $floor(v / 2.0) + 1.0;
    return (l > 3.0) ? 3.0 : (l < -3.0) ? -3.0 : l;
  endfunction

  // Decision-directed SNR of one polarization after a fourth-power phase
  function automatic real snr_of(int p, int first, int last);
    real sr = 0.0;
    real si = 0.0;
    real pw = 0.0;
    real c;
    real s;
    real theta;
    real gain;
    real err = 0.0;
    int  count = 0;
    for (int k = first; k <= last; k++) begin
      if (!seen_valid[k]) continue;
      for (int n = 0; n < S; n++) begin
        real zr = real'(seen_data[k][p][n].re) / SYM_ONE;
        real zi = real'(seen_data[k][p][n].im) / SYM_ONE;
        real r2 = zr * zr - zi * zi;
        real i2 = 2.0 * zr * zi;
        sr += r2 * r2 - i2 * i2;
        si += 2.0 * r2 * i2;
        pw += zr * zr + zi * zi;
        count++;
      end
    end
    if (count == 0) return -99.0;
    theta = $atan2(-si, -sr) / 4.0;
    c     = $cos(theta);
    s     = $sin(theta);
    gain  = $sqrt(10.0 * count / pw);
    for (int k = first; k <= last; k++) begin
      if (!seen_valid[k]) continue;
      for (int n = 0; n < S; n++) begin
        real zr = real'(seen_data[k][p][n].re) / SYM_ONE;
        real zi = real'(seen_data[k][p][n].im) / SYM_ONE;
        real ur = gain * (zr * c + zi * s);
        real ui = gain * (zi * c - zr * s);
        err += (ur - slice(ur)) ** 2 + (ui - slice(ui)) ** 2;
      end
    end
    return 10.0 * $log10(10.0 * count / err);
  endfunction

  // ---------------------------------------------------------------------------
  // Per-clock comparison with the model
  // ---------------------------------------------------------------------------
  task automatic compare(int k);
    sts_t     e = sts_mem[k];
    eq_taps_t m = taps_mem[k];
    bit       ok;
    seen_taps[k]  = out_taps;
    seen_valid[k] = out_valid;
    seen_data[k]  = out_data;
    seen_sing[k]  = out_sts.singular;
    seen_met[k]   = out_sts.cma_met;
    seen_sep[k]   = out_sts.sep;
    seen_mode[k]  = int'(out_sts.mode);

    ok            = out_taps === m;
    check_id(ok, "taps", $sformatf("clock %0d: live taps differ from the model", k));
    if (!ok && !quiet(tap_errors)) begin
      for (int f = 0; f < 4; f++) begin
        for (int t = 0; t < EQ_TAPS; t++) begin
          if (out_taps[f][t] !== m[f][t])
            $display(
                "  filter %0d tap %0d: design %0d %0d, model %0d %0d",
                f,
                t,
                $signed(
                    out_taps[f][t][0]
                ),
                $signed(
                    out_taps[f][t][1]
                ),
                $signed(
                    m[f][t][0]
                ),
                $signed(
                    m[f][t][1]
                )
            );
        end
      end
    end

    ok = out_valid === e.valid;
    if (e.valid) begin
      ok &= out_data === out_mem[k] && out_sat === satword_t'(e.sat);
      ok &= out_side.epoch === e.epoch && out_side.bank === e.bank;
    end
    check_id(ok, "output", $sformatf(
             "clock %0d: output valid %b (model %0d), data %s, clip count %0d (model %0d)",
             k,
             out_valid,
             e.valid,
             (out_data === out_mem[k]) ? "equal" : "differs",
             out_sat,
             e.sat
             ));
    if (!ok) void'(quiet(out_errors));

    // Mode, singularity, CMA met, then error and signal power per polarization
    ok = int'(out_sts.mode) == e.mode;
    ok &= out_sts.singular === e.singular && out_sts.cma_met === e.cma_met;
    ok &= out_sts.err_pow[0] === 16'(e.err_pow[0]) && out_sts.err_pow[1] === 16'(e.err_pow[1]);
    ok &= out_sts.sig_pow[0] === 16'(e.sig_pow[0]) && out_sts.sig_pow[1] === 16'(e.sig_pow[1]);
    check_id(ok, "status", $sformatf(
             "clock %0d: status %0d %b %b %0d %0d %0d %0d, model %0d %0d %0d %0d %0d %0d %0d",
             k,
             out_sts.mode,
             out_sts.singular,
             out_sts.cma_met,
             out_sts.err_pow[0],
             out_sts.err_pow[1],
             out_sts.sig_pow[0],
             out_sts.sig_pow[1],
             e.mode,
             e.singular,
             e.cma_met,
             e.err_pow[0],
             e.err_pow[1],
             e.sig_pow[0],
             e.sig_pow[1]
             ));
    if (!ok) void'(quiet(sts_errors));
  endtask


  // ---------------------------------------------------------------------------
  // Scenario checks on the design outputs
  // ---------------------------------------------------------------------------
  // Each line is KIND NAME, then the values below. NAME is the check id, and
  // the SNR check of a polarization is NAME.snr_x or NAME.snr_y.
  //   snr FIRST LAST MIN     both polarizations at least MIN dB over the clocks
  //   hold FIRST LAST        every tap unchanged over the clocks
  //   energy FIRST LAST MAX  tap energy at most MAX over the clocks
  //   sing FIRST LAST COUNT  at least COUNT singularity pulses
  //   rows CLOCK MAX         row cross-correlation squared at most MAX
  //   mode CLOCK VALUE       status mode at the clock
  //   met FIRST LAST COUNT   at least COUNT cma_met pulses
  //   sep FIRST LAST         separation level equal to the model over the clocks
  task automatic scenario_check(string line);
    string kind;
    string name;
    int    a;
    int    b;
    real   v;
    int    count;
    if ($sscanf(line, "%s %s", kind, name) != 2) $fatal(1, "tb_eq_adapt: check line %s", line);
    case (kind)
      "snr": begin
        void'($sscanf(line, "%s %s %d %d %f", kind, name, a, b, v));
        for (int p = 0; p < NPOL; p++) begin
          real got = snr_of(p, a, b);
          $display("tb_eq_adapt: %s SNR pol %0d over clocks %0d to %0d: %0.2f dB, bound %0.2f dB",
                   name, p, a, b, got, v);
          check_id(got >= v, {name, p ? ".snr_y" : ".snr_x"}, $sformatf(
                   "pol %0d SNR %0.2f dB below %0.2f dB", p, got, v));
        end
      end
      "hold": begin
        void'($sscanf(line, "%s %s %d %d", kind, name, a, b));
        count = 0;
        for (int k = a; k <= b; k++) if (seen_taps[k] !== seen_taps[a]) count++;
        $display("tb_eq_adapt: taps held over clocks %0d to %0d, %0d clocks differ", a, b, count);
        check_id(count == 0, name, $sformatf("taps changed on %0d clocks of a hold", count));
      end
      "energy": begin
        real peak = 0.0;
        void'($sscanf(line, "%s %s %d %d %f", kind, name, a, b, v));
        for (int k = a; k <= b; k++)
        peak = (energy(seen_taps[k]) > peak) ? energy(seen_taps[k]) : peak;
        $display("tb_eq_adapt: peak tap energy %0.3f, bound %0.3f", peak, v);
        check_id(peak <= v, name, $sformatf("tap energy %0.3f above %0.3f", peak, v));
      end
      "sing": begin
        void'($sscanf(line, "%s %s %d %d %d", kind, name, a, b, count));
        v = 0.0;
        for (int k = a; k <= b; k++) v += seen_sing[k];
        $display("tb_eq_adapt: %0d singularity pulses over clocks %0d to %0d", int'(v), a, b);
        check_id(int'(v) >= count, name, $sformatf(
                 "%0d singularity pulses, at least %0d expected", int'(v), count));
      end
      "rows": begin
        void'($sscanf(line, "%s %s %d %f", kind, name, a, v));
        $display("tb_eq_adapt: row correlation %0.4f at clock %0d", row_corr(seen_taps[a]), a);
        check_id(row_corr(seen_taps[a]) <= v, name, $sformatf(
                 "rows still correlated: %0.4f", row_corr(seen_taps[a])));
      end
      "mode": begin
        void'($sscanf(line, "%s %s %d %d", kind, name, a, b));
        check_id(seen_mode[a] == b, name, $sformatf(
                 "mode %0d at clock %0d, %0d expected", seen_mode[a], a, b));
      end
      "met": begin
        void'($sscanf(line, "%s %s %d %d %d", kind, name, a, b, count));
        v = 0.0;
        for (int k = a; k <= b; k++) v += seen_met[k];
        check_id(int'(v) >= count, name, $sformatf(
                 "%0d cma_met pulses, %0d expected", int'(v), count));
      end
      "sep": begin
        void'($sscanf(line, "%s %s %d %d", kind, name, a, b));
        count = 0;
        for (int k = a; k <= b; k++) begin
          if (seen_sep[k] !== sts_mem[k].sep) begin
            if (count < 5)
              $display(
                  "  clock %0d: separation level %b, model %0d", k, seen_sep[k], sts_mem[k].sep
              );
            count++;
          end
        end
        $display("tb_eq_adapt: separation level over clocks %0d to %0d, %0d clocks differ", a, b,
                 count);
        check_id(count == 0, name, $sformatf("separation level differs on %0d clocks", count));
      end
      default: $fatal(1, "tb_eq_adapt: unknown check %s", kind);
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Replay
  // ---------------------------------------------------------------------------
  // Next COUNT integers of a replay file into V
  function automatic void read_row(int fd, string file, int line, int count, ref int v[MAX_FIELDS]);
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%d", v[i]) != 1) $fatal(1, "%s line %0d", file, line);
    end
  endfunction

  task automatic read_script();
    int fd;
    int v  [MAX_FIELDS];
    read_sizes("sizes.txt", {MAX_CYCLES, MAX_TABLE, MAX_TABLE, MAX_CHK});
    n_cfg   = sizes[1];
    n_check = sizes[3];

    fd      = open_read("ctrl.txt");
    for (int k = 0; k < n_cycles; k++) begin
      read_row(fd, "ctrl.txt", k, 10, v);
      step_mem[k] = '{v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8], v[9]};
    end
    $fclose(fd);

    fd = open_read("cfg.txt");
    for (int k = 0; k < n_cfg; k++) begin
      read_row(fd, "cfg.txt", k, 16, v);
      cfg_mem[k]              = '0;
      cfg_mem[k].freeze       = v[0];
      cfg_mem[k].load_taps    = v[1];
      cfg_mem[k].mode         = v[2];
      cfg_mem[k].mu_cma       = v[3];
      cfg_mem[k].mu_rde       = v[4];
      cfg_mem[k].leak         = v[5];
      cfg_mem[k].sing_k       = v[6];
      cfg_mem[k].switch_words = v[7];
      cfg_mem[k].switch_err   = v[8];
      cfg_mem[k].cma_r2       = v[9];
      cfg_mem[k].rde_r2[0]    = v[10];
      cfg_mem[k].rde_r2[1]    = v[11];
      cfg_mem[k].rde_r2[2]    = v[12];
      cfg_mem[k].sing_thr     = v[13];
      cfg_mem[k].est          = v[14];
      cfg_mem[k].sep_thr      = v[15];
    end
    $fclose(fd);

    fd = open_read("exp_sts.txt");
    for (int k = 0; k < n_cycles; k++) begin
      read_row(fd, "exp_sts.txt", k, 12, v);
      sts_mem[k] = '{
          v[0],
          v[1],
          v[2],
          v[3],
          v[4],
          v[5],
          v[6],
          '{v[7], v[8]},
          '{v[9], v[10]},
          v[11]
      };
    end
    $fclose(fd);

    fd = open_read("checks.txt");
    for (int k = 0; k < n_check; k++) begin
      if ($fgets(check_mem[k], fd) == 0) $fatal(1, "checks.txt line %0d", k);
    end
    $fclose(fd);

    $readmemh(path("data.hex"), data_mem);
    $readmemh(path("win.hex"), table_mem);
    $readmemh(path("exp_taps.hex"), taps_mem);
    $readmemh(path("exp_data.hex"), out_mem);
  endtask

  task automatic drive_unit(int cycle);
    ctrl_t c = step_mem[cycle];
    drive_control({c.epoch, c.side_bank, c.side_epoch, c.valid, c.rst_n});
    cfg           = cfg_mem[c.cfg];
    taps          = table_mem[c.win];
    acq.restart   = c.restart;
    acq.run       = c.run;
    acq.eq_run    = c.run;
    acq.cfo_run   = c.run;
    acq.lock      = '0;
    acq.lock_loss = c.lock_loss;
  endtask

  task automatic check_cycle(int cycle);
    if (cycle > 0) compare(cycle - 1);
  endtask

  task automatic check_totals();
    $display("tb_eq_adapt: %0d clocks, %0d tap, %0d output and %0d status mismatches", n_cycles,
             tap_errors, out_errors, sts_errors);
    for (int k = 0; k < n_check; k++) scenario_check(check_mem[k]);
  endtask

  initial replay();

endmodule
