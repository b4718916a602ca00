// =============================================================================
// tb_regs_access.sv : register access types and random traffic
// =============================================================================

module tb_regs_access;

  import ib_pkg::*;
  import ib_regs_pkg::*;
  import ib_regs_model_pkg::*;

  localparam int RANDOM_OPS = 4000;
  localparam int WATCHDOG_CYCLES = 400000;
  // Clocks after a start in which the equalizer and CFO run bits may still be
  // rising: the timing detector latency of the timing recovery specification
  // and a few clocks of margin. The lock test checks them in every clock.
  localparam int RUN_SETTLE = 4 + ($clog2(2 * N) + 2) / 3 + 4;

  `include "ib_regs_harness.svh"

  assign bank_seen        = bank;
  assign epoch_seen       = 1'b0;
  assign epoch_seen_valid = 1'b0;

  // ---------------------------------------------------------------------------
  // Coefficient bank of the multiplier
  // ---------------------------------------------------------------------------
  logic [2*WF-1:0] coef_bank[2][NPOL][N];

  always @(negedge clk) begin
    if (host_wr.valid)
      coef_bank[host_wr.bank][host_wr.pol][host_wr.index] <= {host_wr.im, host_wr.re};
  end

  assign rd_data = coef_bank[!bank][rd_pol][rd_index];

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  logic [    31:0] store           [string];
  logic [    31:0] pending         [string];
  bit              enable;
  bit              dp_reset;
  bit              auto_reacq;
  bit              commit_busy;
  bit              m_epoch;
  logic [    13:0] irq_status;
  bit              cd_src;
  bit              cd_window;
  bit              cd_scan;
  int              win_index;
  bit              win_pol;
  logic [2*WF-1:0] win_entry       [NPOL]   [      N];
  int              tap_index;
  int              tap_filter;
  int              snap_index;
  int              snap_filter;
  logic [    31:0] tap_stage       [   4]   [EQ_TAPS];
  logic [    31:0] tap_snap        [   4]   [EQ_TAPS];
  logic [    31:0] stats_snap      [string];
  int              clock_count = 0;
  int              start_clock = 0;

  always @(posedge clk) clock_count <= clock_count + 1;

  function automatic bit dp_active();
    return enable && !dp_reset;
  endfunction

  function automatic void model_reset();
    foreach (regs[i]) begin
      if (regs[i].kind == STORE) store[regs[i].name] = regs[i].reset;
      if (regs[i].shadow) pending[regs[i].name] = regs[i].reset;
    end
    enable      = 0;
    dp_reset    = 0;
    auto_reacq  = 0;
    commit_busy = 0;
    m_epoch     = 0;
    irq_status  = '0;
    cd_src      = 0;
    cd_window   = 0;
    cd_scan     = 0;
    win_index   = 0;
    win_pol     = 0;
    tap_index   = 0;
    tap_filter  = 0;
    snap_index  = 0;
    snap_filter = 0;
    foreach (tap_stage[f, t]) begin
      tap_stage[f][t] = '0;
      tap_snap[f][t]  = '0;
    end
    tap_stage[0][(EQ_TAPS-1)/2] = 32'h0000_4000;
    tap_stage[3][(EQ_TAPS-1)/2] = 32'h0000_4000;
    foreach (regs[i]) if (is_snapshot(regs[i].name)) stats_snap[regs[i].name] = '0;
  endfunction

  // Live value of a statistic. No counter moves and no SNR estimate or lock
  // arrives here, while the frequency estimate is valid on every clock and is
  // held only while the datapath runs.
  function automatic logic [31:0] live_statistic(string name);
    case (name)
      "SNR_X", "SNR_Y": return status_word(name, fe_sts, cd_sts, tr_sts, eq_sts, cfo_sts);
      "STATS_CFO_X":    return dp_active() ? cfo_sts.est[0] : '0;
      "STATS_CFO_Y":    return dp_active() ? cfo_sts.est[1] : '0;
      default:          return '0;
    endcase
  endfunction

  function automatic logic [31:0] coef_word(logic [2*WF-1:0] entry);
    logic signed [WF-1:0] re;
    logic signed [WF-1:0] im;
    re = entry[WF-1:0];
    im = entry[2*WF-1:WF];
    return {16'(im), 16'(re)};
  endfunction

  function automatic logic [31:0] taps_word(eq_taps_t t, int f, int k);
    return {t[f][k][1], t[f][k][0]};
  endfunction

  // Model of one write: returns the expected error response
  function automatic bit model_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    int           r;
    string        name;
    logic  [31:0] bm;
    logic  [31:0] merged;
    bit           commit_req;
    bit           gen_req;
    bit           src_next;
    bit           scan_go;
    bit           was_active;
    r  = find(addr);
    bm = byte_mask(strb);
    if (r < 0) return 1;
    name = regs[r].name;
    if (regs[r].kind == RO || name == "EQ_SNAP_DATA") return 1;
    if (regs[r].kind == STORE) begin
      store[name] = ((store[name] & ~bm) | (data & bm)) & regs[r].mask;
      return 0;
    end
    case (name)
      "CTRL": begin
        commit_req = strb[1] && data[CTRL_COMMIT];
        if (commit_req && commit_busy) return 1;
        was_active = dp_active();
        if (strb[0]) begin
          enable     = data[0];
          dp_reset   = data[1];
          auto_reacq = data[2];
        end
        if (dp_active() && (!was_active || (strb[1] && data[CTRL_ACQ_RESTART])))
          start_clock = clock_count;
        if (commit_req) begin
          foreach (pending[key]) pending[key] = store[key];
          if (dp_active()) begin
            m_epoch     = !m_epoch;
            commit_busy = 1;
          end else begin
            irq_status[IRQ_COMMIT_DONE] = 1;
          end
        end else if (!dp_active() && commit_busy) begin
          commit_busy                 = 0;
          irq_status[IRQ_COMMIT_DONE] = 1;
        end
      end
      "IRQ_STATUS": irq_status &= ~14'(data & bm);
      "CD_CTRL": begin
        src_next = strb[0] ? data[0] : cd_src;
        gen_req  = strb[1] && data[CD_CTRL_GEN];
        scan_go  = strb[1] && data[CD_CTRL_SCAN_GO];
        if (gen_req && !src_next) return 1;
        if (src_next != cd_src && cd_sts.scan_busy) return 1;
        if (scan_go && (!dp_active() || cd_sts.scan_busy || gen_req)) return 1;
        if (gen_req && cd_sts.scan_busy) return 1;
        if (strb[0]) begin
          cd_src    = data[0];
          cd_window = data[1];
          cd_scan   = data[2];
        end
      end
      "CD_WIN_INDEX": begin
        merged = ((32'(win_index) | (32'(win_pol) << 16)) & ~bm) | (data & bm);
        if (merged[11:0] >= N) return 1;
        win_index = merged[11:0];
        win_pol   = merged[16];
      end
      "CD_WIN_DATA": begin
        if (strb == 0) return 0;
        if (cd_src) return 1;
        merged = (coef_word(win_entry[win_pol][win_index]) & ~bm) | (data & bm);
        win_entry[win_pol][win_index] = {merged[16+:WF], merged[0+:WF]};
        if (win_index == N - 1) begin
          win_index = 0;
          win_pol   = !win_pol;
        end else begin
          win_index++;
        end
      end
      "EQ_TAP_INDEX", "EQ_SNAP_INDEX": begin
        merged = name == "EQ_TAP_INDEX" ? (32'(tap_index) | (32'(tap_filter) << 8))
                                        : (32'(snap_index) | (32'(snap_filter) << 8));
        merged = (merged & ~bm) | (data & bm);
        if (merged[4:0] >= EQ_TAPS) return 1;
        if (name == "EQ_TAP_INDEX") begin
          tap_index  = merged[4:0];
          tap_filter = merged[9:8];
        end else begin
          snap_index  = merged[4:0];
          snap_filter = merged[9:8];
        end
      end
      "EQ_TAP_DATA": begin
        if (strb == 0) return 0;
        if (commit_busy && pending["EQ_CTRL"][1]) return 1;
        tap_stage[tap_filter][tap_index] = (tap_stage[tap_filter][tap_index] & ~bm) | (data & bm);
        if (tap_index == EQ_TAPS - 1) begin
          tap_index  = 0;
          tap_filter = (tap_filter + 1) % 4;
        end else begin
          tap_index++;
        end
      end
      "STATS_CTRL": begin
        if (strb[0] && data[STATS_SNAP]) begin
          foreach (stats_snap[key]) stats_snap[key] = live_statistic(key);
        end
      end
      "EQ_SNAP_CTRL": begin
        if (strb[0] && data[EQ_SNAP_TAKE]) begin
          if (!dp_active()) return 1;
          foreach (tap_snap[f, t]) tap_snap[f][t] = taps_word(taps_in, f, t);
        end
      end
      default:      ;
    endcase
    return 0;
  endfunction

  // Model of one read: returns the expected error response, data and mask
  function automatic bit model_read(logic [11:0] addr, output logic [31:0] data,
                                    output logic [31:0] mask);
    int    r;
    string name;
    r    = find(addr);
    mask = '1;
    data = '0;
    if (r < 0) begin
      mask = '0;
      return 1;
    end
    name = regs[r].name;
    case (regs[r].kind)
      STORE:   data = store[name];
      ACTION:  data = '0;
      default: ;
    endcase
    case (name)
      "ID", "VERSION", "BUILD0", "BUILD1": data = regs[r].reset;
      "CTRL":                              data = {29'd0, auto_reacq, dp_reset, enable};
      "STATUS": begin
        data                     = '0;
        data[STATUS_COMMIT_BUSY] = commit_busy;
        data[STATUS_SCAN_BUSY]   = cd_sts.scan_busy;
        data[STATUS_EPOCH]       = m_epoch;
        data[STATUS_DP_ACTIVE]   = dp_active();
      end
      "IRQ_STATUS":                        data = 32'(irq_status);
      "EPOCH": begin
        data = 32'(m_epoch);
        mask = 32'h1;
      end
      "CD_CTRL":                           data = {29'd0, cd_scan, cd_window, cd_src};
      "CD_STATUS":                         data = {cd_sts.disp_used, 14'd0, cd_sts.scan_busy, 1'b0};
      "CD_WIN_INDEX":                      data = 32'(win_index) | (32'(win_pol) << 16);
      "CD_WIN_DATA":                       data = coef_word(win_entry[win_pol][win_index]);
      "EQ_TAP_INDEX":                      data = 32'(tap_index) | (32'(tap_filter) << 8);
      "EQ_TAP_DATA":                       data = tap_stage[tap_filter][tap_index];
      "EQ_SNAP_INDEX":                     data = 32'(snap_index) | (32'(snap_filter) << 8);
      "EQ_SNAP_DATA": begin
        data = tap_snap[snap_filter][snap_index];
        if (snap_index == EQ_TAPS - 1) begin
          snap_index  = 0;
          snap_filter = (snap_filter + 1) % 4;
        end else begin
          snap_index++;
        end
      end
      // The sequencer stays in IDLE, where the three run bits follow the datapath
      "ACQ_STATUS": begin
        // RUN stays clear here, so IDLE: the equalizer bit follows the tone,
        // valid in every clock, and the CFO bit the fixed separation level
        if (dp_active()) begin
          data = (32'(1) << ACQ_STS_TR_RUN) | (32'(1) << ACQ_STS_EQ_RUN)
               | (32'(eq_sts.sep) << ACQ_STS_CFO_RUN);
        end
        if (clock_count - start_clock < RUN_SETTLE) begin
          mask = ~((32'(1) << ACQ_STS_EQ_RUN) | (32'(1) << ACQ_STS_CFO_RUN));
        end
      end
      "CFO_EST_X":                         data = dp_active() ? cfo_sts.est[0] : '0;
      "CFO_EST_Y":                         data = dp_active() ? cfo_sts.est[1] : '0;
      "TR_TONE":                           data = dp_active() ? tr_sts.tone : '0;
      "DM_SCALE_RD":                       data = {snr_sts.scale[1], snr_sts.scale[0]};
      "CD_SCAN_DISP":                      data = 32'(scan_disp);
      default: begin
        if (is_snapshot(name)) data = stats_snap[name];
        else if (regs[r].kind == RO)
          data = status_word(name, fe_sts, cd_sts, tr_sts, eq_sts, cfo_sts);
      end
    endcase
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic void expect_bits(string what, logic [31:0] got, logic [31:0] want,
                                      logic [31:0] mask = '1);
    checks++;
    if ((got & mask) !== (want & mask)) begin
      errors++;
      $error("%s: got 0x%08h, expected 0x%08h", what, got, want);
    end
  endfunction

  function automatic void check_outputs(string where);
    dp_cfg_t want;
    want = expected_cfg(pending);
    checks++;
    if (cfg !== want) begin
      errors++;
      $error("%s: o_cfg 0x%0h, expected 0x%0h", where, cfg, want);
    end
    expect_bits({where, ": o_dp_rst_n"}, 32'(dp_rst_n), 32'(dp_active()));
    expect_bits({where, ": o_epoch"}, 32'(epoch), 32'(m_epoch));
    expect_bits({where, ": o_cd_cfg"}, {cd_cfg.src_gen, cd_cfg.window, cd_cfg.scan}, {
                cd_src, cd_window, cd_scan});
    expect_bits({where, ": o_cd_cfg.disp"}, 32'(cd_cfg.disp), store["CD_DISP"], 32'hFFFF);
    expect_bits({where, ": o_cd_cfg.scan_base"}, 32'(cd_cfg.scan_base), store["CD_SCAN_BASE"],
                32'hFFFF);
    expect_bits({where, ": o_cd_cfg scan"}, {cd_cfg.scan_blocks, cd_cfg.scan_count, cd_cfg.scan_step
                }, store["CD_SCAN_CFG"]);
    expect_bits({where, ": o_irq"}, 32'(irq), 32'(|(irq_status & store["IRQ_ENABLE"][13:0])));
    expect_bits({where, ": o_acq_ctl.run"}, 32'(acq_ctl.run), 32'(dp_active()));
    expect_bits({where, ": o_acq_ctl.lock"}, 32'(acq_ctl.lock), 32'h0);
    for (int f = 0; f < 4; f++) begin
      for (int t = 0; t < EQ_TAPS_MAX; t++) begin
        expect_bits($sformatf("%s: o_taps[%0d][%0d]", where, f, t), taps_word(taps_out, f, t),
                    t < EQ_TAPS ? tap_stage[f][t] : '0);
      end
    end
  endfunction

  task automatic do_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] rdata;
    bit          slverr;
    bit          want;
    want = model_write(addr, data, strb);
    u_apb.transfer(1'b1, addr, data, strb, rdata, slverr);
    expect_bits($sformatf("write 0x%03h = 0x%08h strobe %b: PSLVERR", addr, data, strb),
                32'(slverr), 32'(want));
  endtask

  task automatic do_read(logic [11:0] addr);
    logic [31:0] rdata;
    logic [31:0] want;
    logic [31:0] mask;
    bit          slverr;
    bit          want_err;
    want_err = model_read(addr, want, mask);
    u_apb.transfer(1'b0, addr, '0, '0, rdata, slverr);
    expect_bits($sformatf("read 0x%03h: PSLVERR", addr), 32'(slverr), 32'(want_err));
    expect_bits($sformatf("read 0x%03h", addr), rdata, want, mask);
  endtask

  // ---------------------------------------------------------------------------
  // Directed parts
  // ---------------------------------------------------------------------------
  // Every register once in address order, then writes of each kind
  task automatic access_types();
    logic [31:0] pattern;
    foreach (regs[i]) do_read(regs[i].addr);
    foreach (regs[i]) begin
      case (regs[i].kind)
        STORE: begin
          do_write(regs[i].addr, '1, 4'hF);
          do_read(regs[i].addr);
          do_write(regs[i].addr, '0, 4'hF);
          do_read(regs[i].addr);
          do_write(regs[i].addr, regs[i].reset, 4'hF);
        end
        RO: begin
          do_write(regs[i].addr, '1, 4'hF);
          do_read(regs[i].addr);
          do_write(regs[i].addr, '0, 4'h0);
        end
        default: ;
      endcase
    end
    check_outputs("access types");

    // Byte strobes one lane at a time, and no lane at all
    foreach (regs[i]) begin
      if (regs[i].kind == STORE) begin
        for (int b = 0; b < 4; b++) begin
          pattern = $urandom();
          do_write(regs[i].addr, pattern, 4'(1 << b));
          do_read(regs[i].addr);
        end
        do_write(regs[i].addr, ~store[regs[i].name], 4'h0);
        do_read(regs[i].addr);
      end
    end
    check_outputs("strobes");
  endtask

  // Addresses near and between registers
  task automatic unmapped();
    logic [11:0] addr;
    for (int k = 0; k < 300; k++) begin
      addr = 12'($urandom());
      if (k % 3 == 0) addr = regs[$urandom_range(regs.size()-1)].addr + 12'($urandom_range(1, 3));
      if (find(addr) >= 0) continue;
      do_read(addr);
      do_write(addr, $urandom(), 4'($urandom()));
    end
    check_outputs("unmapped");
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] random_data(string name);
    logic [31:0] data;
    data = $urandom();
    case (name)
      // Keep commits and mode changes occasional
      "CTRL": begin
        data = 32'($urandom_range(7));
        if ($urandom_range(5) == 0) data[CTRL_COMMIT] = 1'b1;
        if ($urandom_range(9) == 0) data[CTRL_ACQ_RESTART] = 1'b1;
      end
      // Swaps are covered by the control test, since the bank tag moves
      "CD_CTRL": data[CD_CTRL_SWAP] = 1'b0;
      // The sequencer is covered by the lock test
      "ACQ_CTRL": data[ACQ_CTRL_RUN] = 1'b0;
      "CD_WIN_INDEX", "EQ_TAP_INDEX", "EQ_SNAP_INDEX":
      if ($urandom_range(3) != 0) data &= 32'h0001_001F;
      default: ;
    endcase
    return data;
  endfunction

  task automatic random_traffic(int ops);
    int          r;
    logic [11:0] addr;
    logic [ 3:0] strb;
    do_write(addr_of("ACQ_CTRL"), regs[find_name("ACQ_CTRL")].reset, 4'hF);
    for (int k = 0; k < ops; k++) begin
      if ($urandom_range(19) == 0) begin
        addr = 12'($urandom());
      end else begin
        r    = $urandom_range(regs.size() - 1);
        addr = regs[r].addr;
      end
      strb = $urandom_range(3) == 0 ? 4'($urandom()) : 4'hF;
      if ($urandom_range(1)) begin
        r = find(addr);
        do_write(addr, random_data(r >= 0 ? regs[r].name : ""), strb);
      end else begin
        do_read(addr);
      end
      if ($urandom_range(7) == 0) u_apb.idle($urandom_range(3));
      if (k % 16 == 0) check_outputs($sformatf("random op %0d", k));
    end
    check_outputs("random end");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    build_table();

    fe_sts            = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    cd_sts            = {$urandom(), $urandom()};
    cd_sts.gen_busy   = 1'b0;
    cd_sts.gen_done   = 1'b0;
    cd_sts.swap_req   = 1'b0;
    cd_sts.clamp      = 1'b0;
    cd_sts.scan_done  = 1'b0;
    tr_sts            = {$urandom(), $urandom(), $urandom()};
    tr_sts.drop       = 1'b0;
    tr_sts.tone_valid = 1'b1;
    eq_sts            = {$urandom(), $urandom(), $urandom()};
    eq_sts.singular   = 1'b0;
    cfo_sts           = {$urandom(), $urandom(), $urandom(), $urandom()};
    cfo_sts.est_valid = 1'b1;
    snr_sts           = {$urandom(), $urandom(), $urandom()};
    snr_sts.valid     = 1'b0;
    snr_sts.avg_valid = 1'b0;
    scan_disp         = 16'($urandom());
    for (int f = 0; f < 4; f++) begin
      for (int t = 0; t < EQ_TAPS_MAX; t++) taps_in[f][t] = $urandom();
    end
    foreach (coef_bank[b, p, i]) coef_bank[b][p][i] = '0;
    foreach (win_entry[p, i]) win_entry[p][i] = '0;

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    model_reset();
    check_outputs("reset");

    access_types();
    unmapped();
    random_traffic(RANDOM_OPS);

    report_result();
    $finish;
  end

endmodule
