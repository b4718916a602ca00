// =============================================================================
// ib_regs_model_pkg.sv : register map model for the register tests
// =============================================================================

package ib_regs_model_pkg;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  // ---------------------------------------------------------------------------
  // Register table
  // ---------------------------------------------------------------------------
  // Kinds: STORE holds what is written under its mask, RO refuses writes,
  // ACTION has write-one fields only and reads 0, SPECIAL is modelled by the
  // testbench itself (control, interrupt status, windows).
  typedef enum {
    STORE,
    RO,
    ACTION,
    SPECIAL
  } kind_e;

  typedef struct {
    string       name;
    logic [11:0] addr;
    kind_e       kind;
    bit          shadow;
    logic [31:0] mask;
    logic [31:0] reset;
  } reg_t;

  reg_t regs[$];

  function automatic void add(string name, logic [11:0] addr, kind_e kind, bit shadow,
                              logic [31:0] mask, logic [31:0] reset);
    regs.push_back('{name: name, addr: addr, kind: kind, shadow: shadow, mask: mask,
                   reset: reset});
  endfunction

  // Typed from the register tables of the interface specification
  function automatic void build_table();
    regs.delete();
    add("ID", 12'h000, RO, 0, '0, 32'h4942_5251);
    add("VERSION", 12'h004, RO, 0, '0, 32'h0001_0001);
    add("BUILD0", 12'h008, RO, 0, '0, (32'(EQ_TAPS) << 16) | 32'(N));
    add("BUILD1", 12'h00C, RO, 0, '0, (32'(WE) << 24) | (32'(WF) << 16) | (32'(WT) << 8) | 32'(WD));
    add("CTRL", 12'h010, SPECIAL, 0, 32'h0000_0007, 32'h0000_0000);
    add("STATUS", 12'h014, RO, 0, '0, 32'h0000_0000);
    add("IRQ_STATUS", 12'h018, SPECIAL, 0, 32'h0000_3FFF, 32'h0000_0000);
    add("IRQ_ENABLE", 12'h01C, STORE, 0, 32'h0000_3FFF, 32'h0000_0000);
    add("EPOCH", 12'h020, RO, 0, '0, 32'h0000_0000);
    add("FE_CTRL", 12'h040, STORE, 1, 32'h000F_FF77, 32'h0006_8800);
    add("FE_SKEW", 12'h044, STORE, 1, 32'h0F0F_0F0F, 32'h0000_0000);
    add("FE_AGC_TGT", 12'h048, STORE, 1, 32'h0000_FFFF, 32'h0000_2400);
    add("FE_DC_PRE_X", 12'h04C, STORE, 1, 32'hFFFF_FFFF, 32'h0000_0000);
    add("FE_DC_PRE_Y", 12'h050, STORE, 1, 32'hFFFF_FFFF, 32'h0000_0000);
    add("FE_IQ_PRE", 12'h054, STORE, 1, 32'hFFFF_FFFF, 32'h0000_0000);
    add("FE_AGC_PRE_X", 12'h058, STORE, 1, 32'hFFFF_FFFF, 32'h0900_0900);
    add("FE_AGC_PRE_Y", 12'h05C, STORE, 1, 32'hFFFF_FFFF, 32'h0900_0900);
    add("FE_DC_X", 12'h060, RO, 0, '0, 32'h0000_0000);
    add("FE_DC_Y", 12'h064, RO, 0, '0, 32'h0000_0000);
    add("FE_IQ", 12'h068, RO, 0, '0, 32'h0000_0000);
    add("FE_AGC_X", 12'h06C, RO, 0, '0, 32'h0000_0000);
    add("FE_AGC_Y", 12'h070, RO, 0, '0, 32'h0000_0000);
    add("CD_CTRL", 12'h080, SPECIAL, 0, 32'h0000_0007, 32'h0000_0000);
    add("CD_DISP", 12'h084, STORE, 0, 32'h0000_FFFF, 32'h0000_0000);
    add("CD_STATUS", 12'h088, RO, 0, '0, 32'h0000_0000);
    add("CD_WIN_INDEX", 12'h08C, SPECIAL, 0, 32'h0001_0FFF, 32'h0000_0000);
    add("CD_WIN_DATA", 12'h090, SPECIAL, 0, 32'hFFFF_FFFF, 32'h0000_0000);
    add("CD_SCAN_CFG", 12'h094, STORE, 0, 32'hFFFF_FFFF, 32'h0410_0064);
    add("CD_SCAN_BASE", 12'h098, STORE, 0, 32'h0000_FFFF, 32'h0000_0000);
    add("CD_TONE", 12'h09C, RO, 0, '0, 32'h0000_0000);
    add("CD_SCAN_DISP", 12'h0A0, RO, 0, '0, 32'h0000_0000);
    add("TR_CTRL", 12'h0C0, STORE, 1, 32'h0000_FF03, 32'h0000_A400);
    add("TR_BINS", 12'h0C4, STORE, 1, 32'h03FF_03FF,
        (32'((77 * N) / 160) << 16) | 32'((63 * N + 159) / 160));
    add("TR_PERIOD", 12'h0C8, STORE, 1, 32'hFFFF_FFFF, 32'h1249_2492);
    add("TR_PHASE", 12'h0CC, STORE, 1, 32'hFFFF_FFFF, 32'h0000_0000);
    add("TR_PERIOD_RD", 12'h0D0, RO, 0, '0, 32'h0000_0000);
    add("TR_TONE", 12'h0D4, RO, 0, '0, 32'h0000_0000);
    // MU_CMA and ERR per build, from the register map
    add("EQ_CTRL", 12'h100, STORE, 1, 32'h01FF_FF33,
        32'h0140_B000 | (32'((EQ_TAPS > 15 || (EQ_TAPS > 7 && N <= 64)) ? 10 : 9) << 8));
    add("EQ_SWITCH", 12'h104, STORE, 1, 32'hFFFF_FFFF, {
        16'((N > 64 && N <= 256 && EQ_TAPS <= 15) ? 'h0120 : 'h0100), 16'd2048});
    add("EQ_RADIUS", 12'h108, STORE, 1, 32'h0000_FFFF, 32'h0000_0D33);
    add("EQ_RDE_R01", 12'h10C, STORE, 1, 32'hFFFF_FFFF, 32'h0A00_0200);
    add("EQ_RDE_R2", 12'h110, STORE, 1, 32'h0000_FFFF, 32'h0000_1200);
    add("EQ_SING", 12'h114, STORE, 1, 32'hFFFF_FFFF, 32'h1000_2000);
    add("EQ_TAP_INDEX", 12'h118, SPECIAL, 0, 32'h0000_031F, 32'h0000_0000);
    add("EQ_TAP_DATA", 12'h11C, SPECIAL, 0, 32'hFFFF_FFFF, 32'h0000_0000);
    add("EQ_SNAP_CTRL", 12'h120, ACTION, 0, '0, 32'h0000_0000);
    add("EQ_SNAP_INDEX", 12'h124, SPECIAL, 0, 32'h0000_031F, 32'h0000_0000);
    add("EQ_SNAP_DATA", 12'h128, SPECIAL, 0, '0, 32'h0000_0000);
    add("EQ_STATUS", 12'h12C, RO, 0, '0, 32'h0000_0000);
    add("CFO_CTRL", 12'h140, STORE, 1, 32'h000F_FF07, 32'h0006_4404);
    add("CFO_FREQ", 12'h144, STORE, 1, 32'hFFFF_FFFF, 32'h0000_0000);
    add("CFO_EST", 12'h148, RO, 0, '0, 32'h0000_0000);
    add("CFO_EST_X", 12'h14C, RO, 0, '0, 32'h0000_0000);
    add("CFO_EST_Y", 12'h150, RO, 0, '0, 32'h0000_0000);
    add("CPR_CTRL", 12'h180, STORE, 1, 32'hFFFF_FF01, 32'h0000_1000);
    add("DM_CTRL", 12'h1C0, STORE, 1, 32'h0000_0007, 32'h0000_0000);
    add("DM_SCALE", 12'h1C4, STORE, 1, 32'h0000_FFFF, 32'h0000_1000);
    add("DM_SCALE_RD", 12'h1C8, RO, 0, '0, 32'h0000_0000);
    add("ACQ_CTRL", 12'h200, STORE, 0, 32'h0000_FF05, 32'h0000_1800);
    add("ACQ_STATUS", 12'h204, RO, 0, '0, 32'h0000_0000);
    // WINDOWS and RISE per build, from the register map
    add("LOCK_CFG", 12'h208, STORE, 0, 32'hFFFF_FFFF, {
        8'((N == 64) ? 77 : (N == 256) ? 115 : 90),
        8'((N == 64) ? 48 : (N == 256) ? 16 : 8),
        16'h0C00
        });
    add("STATS_CTRL", 12'h240, ACTION, 0, '0, 32'h0000_0000);
    add("SNR_X", 12'h244, RO, 0, '0, 32'h0000_0000);
    add("SNR_Y", 12'h248, RO, 0, '0, 32'h0000_0000);
    add("SLIP_X", 12'h24C, RO, 0, '0, 32'h0000_0000);
    add("SLIP_Y", 12'h250, RO, 0, '0, 32'h0000_0000);
    add("SING_COUNT", 12'h254, RO, 0, '0, 32'h0000_0000);
    add("DROP_COUNT", 12'h258, RO, 0, '0, 32'h0000_0000);
    add("LOSS_COUNT", 12'h25C, RO, 0, '0, 32'h0000_0000);
    add("SNR_EST", 12'h260, RO, 0, '0, 32'h0000_0000);
    add("STATS_CFO_X", 12'h264, RO, 0, '0, 32'h0000_0000);
    add("STATS_CFO_Y", 12'h268, RO, 0, '0, 32'h0000_0000);
    add("STATS_LOCK", 12'h26C, RO, 0, '0, 32'h0000_0000);
    for (int k = 0; k < NSAT; k++) begin
      add($sformatf("SAT%0d", k), 12'h280 + 12'(4 * k), RO, 0, '0, 32'h0000_0000);
    end
  endfunction

  function automatic int find(logic [11:0] addr);
    foreach (regs[i]) if (regs[i].addr == addr) return i;
    return -1;
  endfunction

  function automatic int find_name(string name);
    foreach (regs[i]) if (regs[i].name == name) return i;
    $fatal(1, "model: no register %s", name);
    return -1;
  endfunction

  function automatic logic [11:0] addr_of(string name);
    return regs[find_name(name)].addr;
  endfunction

  function automatic logic [31:0] byte_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration expected from the pending register values
  // ---------------------------------------------------------------------------
  typedef logic [31:0] words_t[string];

  function automatic logic [15:0] half(logic [31:0] word, int upper);
    return upper ? word[31:16] : word[15:0];
  endfunction

  function automatic dp_cfg_t expected_cfg(words_t w);
    dp_cfg_t c;
    c                 = '0;
    c.fe.skew[0]      = w["FE_SKEW"][3:0];
    c.fe.skew[1]      = w["FE_SKEW"][11:8];
    c.fe.skew[2]      = w["FE_SKEW"][19:16];
    c.fe.skew[3]      = w["FE_SKEW"][27:24];
    c.fe.dc_freeze    = w["FE_CTRL"][0];
    c.fe.iq_freeze    = w["FE_CTRL"][1];
    c.fe.agc_freeze   = w["FE_CTRL"][2];
    c.fe.dc_preset    = w["FE_CTRL"][4];
    c.fe.iq_preset    = w["FE_CTRL"][5];
    c.fe.agc_preset   = w["FE_CTRL"][6];
    c.fe.dc_mu        = w["FE_CTRL"][11:8];
    c.fe.iq_mu        = w["FE_CTRL"][15:12];
    c.fe.agc_mu       = w["FE_CTRL"][19:16];
    c.fe.agc_target   = half(w["FE_AGC_TGT"], 0);
    c.fe.dc_init[0]   = half(w["FE_DC_PRE_X"], 0);
    c.fe.dc_init[1]   = half(w["FE_DC_PRE_X"], 1);
    c.fe.dc_init[2]   = half(w["FE_DC_PRE_Y"], 0);
    c.fe.dc_init[3]   = half(w["FE_DC_PRE_Y"], 1);
    c.fe.iq_init[0]   = half(w["FE_IQ_PRE"], 0);
    c.fe.iq_init[1]   = half(w["FE_IQ_PRE"], 1);
    c.fe.agc_init[0]  = half(w["FE_AGC_PRE_X"], 0);
    c.fe.agc_init[1]  = half(w["FE_AGC_PRE_X"], 1);
    c.fe.agc_init[2]  = half(w["FE_AGC_PRE_Y"], 0);
    c.fe.agc_init[3]  = half(w["FE_AGC_PRE_Y"], 1);
    c.tr.freeze       = w["TR_CTRL"][0];
    c.tr.preset       = w["TR_CTRL"][1];
    c.tr.kp           = w["TR_CTRL"][11:8];
    c.tr.ki           = w["TR_CTRL"][15:12];
    c.tr.bin_lo       = w["TR_BINS"][9:0];
    c.tr.bin_hi       = w["TR_BINS"][25:16];
    c.tr.period       = w["TR_PERIOD"];
    c.tr.phase        = w["TR_PHASE"];
    c.eq.freeze       = w["EQ_CTRL"][0];
    c.eq.load_taps    = w["EQ_CTRL"][1];
    c.eq.mode         = w["EQ_CTRL"][5:4];
    c.eq.mu_cma       = w["EQ_CTRL"][11:8];
    c.eq.mu_rde       = w["EQ_CTRL"][15:12];
    c.eq.leak         = w["EQ_CTRL"][19:16];
    c.eq.sing_k       = w["EQ_CTRL"][23:20];
    c.eq.est          = w["EQ_CTRL"][24];
    c.eq.switch_words = half(w["EQ_SWITCH"], 0);
    c.eq.switch_err   = half(w["EQ_SWITCH"], 1);
    c.eq.cma_r2       = half(w["EQ_RADIUS"], 0);
    c.eq.rde_r2[0]    = half(w["EQ_RDE_R01"], 0);
    c.eq.rde_r2[1]    = half(w["EQ_RDE_R01"], 1);
    c.eq.rde_r2[2]    = half(w["EQ_RDE_R2"], 0);
    c.eq.sing_thr     = half(w["EQ_SING"], 0);
    c.eq.sep_thr      = half(w["EQ_SING"], 1);
    c.cfo.freeze      = w["CFO_CTRL"][0];
    c.cfo.preset      = w["CFO_CTRL"][1];
    c.cfo.gear        = w["CFO_CTRL"][2];
    c.cfo.gain        = w["CFO_CTRL"][11:8];
    c.cfo.avg         = w["CFO_CTRL"][15:12];
    c.cfo.fine        = w["CFO_CTRL"][19:16];
    c.cfo.freq        = w["CFO_FREQ"];
    c.cpr.bypass      = w["CPR_CTRL"][0];
    c.cpr.slip_thr    = w["CPR_CTRL"][15:8];
    c.cpr.phase       = half(w["CPR_CTRL"], 1);
    c.dm.scale_ovr    = w["DM_CTRL"][0];
    c.dm.pol_swap     = w["DM_CTRL"][1];
    c.dm.diff         = w["DM_CTRL"][2];
    c.dm.scale        = half(w["DM_SCALE"], 0);
    return c;
  endfunction

  // Registers of the statistics block, which read the snapshot
  function automatic bit is_snapshot(string name);
    case (name)
      "SNR_X", "SNR_Y", "SLIP_X", "SLIP_Y", "SING_COUNT", "DROP_COUNT", "LOSS_COUNT", "SNR_EST",
      "STATS_CFO_X", "STATS_CFO_Y", "STATS_LOCK":
      return 1;
      default: return name.len() > 3 && name.substr(0, 2) == "SAT";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Read-only words from the status inputs
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] pair(logic [15:0] low, logic [15:0] high);
    return {high, low};
  endfunction

  function automatic logic [31:0] status_word(string name, fe_sts_t fe, cd_sts_t cd, tr_sts_t tr,
                                              eq_sts_t eq, cfo_sts_t cfo);
    case (name)
      "FE_DC_X":      return pair(fe.dc[0], fe.dc[1]);
      "FE_DC_Y":      return pair(fe.dc[2], fe.dc[3]);
      "FE_IQ":        return pair(fe.rho[0], fe.rho[1]);
      "FE_AGC_X":     return pair(fe.gain[0], fe.gain[1]);
      "FE_AGC_Y":     return pair(fe.gain[2], fe.gain[3]);
      "CD_TONE":      return cd.tone;
      "TR_PERIOD_RD": return tr.period;
      "EQ_STATUS":    return 32'(eq.mode);
      "CFO_EST":      return cfo.freq;
      "SNR_X":        return pair(eq.err_pow[0], eq.sig_pow[0]);
      "SNR_Y":        return pair(eq.err_pow[1], eq.sig_pow[1]);
      default:        return 'x;
    endcase
  endfunction

endpackage
