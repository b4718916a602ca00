// =============================================================================
// tb_regs_header.sv : software header against package and decode
// =============================================================================

module tb_regs_header;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;

  `include "ib_regs_harness.svh"

  assign rd_data          = '0;
  assign bank_seen        = bank;
  assign epoch_seen       = 1'b0;
  assign epoch_seen_valid = 1'b0;

  // ---------------------------------------------------------------------------
  // Package names
  // ---------------------------------------------------------------------------
  int pkg_addr [string];
  int pkg_field[string];

  function automatic void package_tables();
    pkg_addr["ID"]                      = A_ID;
    pkg_addr["VERSION"]                 = A_VERSION;
    pkg_addr["BUILD0"]                  = A_BUILD0;
    pkg_addr["BUILD1"]                  = A_BUILD1;
    pkg_addr["CTRL"]                    = A_CTRL;
    pkg_addr["STATUS"]                  = A_STATUS;
    pkg_addr["IRQ_STATUS"]              = A_IRQ_STATUS;
    pkg_addr["IRQ_ENABLE"]              = A_IRQ_ENABLE;
    pkg_addr["EPOCH"]                   = A_EPOCH;
    pkg_addr["FE_CTRL"]                 = A_FE_CTRL;
    pkg_addr["FE_SKEW"]                 = A_FE_SKEW;
    pkg_addr["FE_AGC_TGT"]              = A_FE_AGC_TGT;
    pkg_addr["FE_DC_PRE_X"]             = A_FE_DC_PRE_X;
    pkg_addr["FE_DC_PRE_Y"]             = A_FE_DC_PRE_Y;
    pkg_addr["FE_IQ_PRE"]               = A_FE_IQ_PRE;
    pkg_addr["FE_AGC_PRE_X"]            = A_FE_AGC_PRE_X;
    pkg_addr["FE_AGC_PRE_Y"]            = A_FE_AGC_PRE_Y;
    pkg_addr["FE_DC_X"]                 = A_FE_DC_X;
    pkg_addr["FE_DC_Y"]                 = A_FE_DC_Y;
    pkg_addr["FE_IQ"]                   = A_FE_IQ;
    pkg_addr["FE_AGC_X"]                = A_FE_AGC_X;
    pkg_addr["FE_AGC_Y"]                = A_FE_AGC_Y;
    pkg_addr["CD_CTRL"]                 = A_CD_CTRL;
    pkg_addr["CD_DISP"]                 = A_CD_DISP;
    pkg_addr["CD_STATUS"]               = A_CD_STATUS;
    pkg_addr["CD_WIN_INDEX"]            = A_CD_WIN_INDEX;
    pkg_addr["CD_WIN_DATA"]             = A_CD_WIN_DATA;
    pkg_addr["CD_SCAN_CFG"]             = A_CD_SCAN_CFG;
    pkg_addr["CD_SCAN_BASE"]            = A_CD_SCAN_BASE;
    pkg_addr["CD_TONE"]                 = A_CD_TONE;
    pkg_addr["CD_SCAN_DISP"]            = A_CD_SCAN_DISP;
    pkg_addr["TR_CTRL"]                 = A_TR_CTRL;
    pkg_addr["TR_BINS"]                 = A_TR_BINS;
    pkg_addr["TR_PERIOD"]               = A_TR_PERIOD;
    pkg_addr["TR_PHASE"]                = A_TR_PHASE;
    pkg_addr["TR_PERIOD_RD"]            = A_TR_PERIOD_RD;
    pkg_addr["TR_TONE"]                 = A_TR_TONE;
    pkg_addr["EQ_CTRL"]                 = A_EQ_CTRL;
    pkg_addr["EQ_SWITCH"]               = A_EQ_SWITCH;
    pkg_addr["EQ_RADIUS"]               = A_EQ_RADIUS;
    pkg_addr["EQ_RDE_R01"]              = A_EQ_RDE_R01;
    pkg_addr["EQ_RDE_R2"]               = A_EQ_RDE_R2;
    pkg_addr["EQ_SING"]                 = A_EQ_SING;
    pkg_addr["EQ_TAP_INDEX"]            = A_EQ_TAP_INDEX;
    pkg_addr["EQ_TAP_DATA"]             = A_EQ_TAP_DATA;
    pkg_addr["EQ_SNAP_CTRL"]            = A_EQ_SNAP_CTRL;
    pkg_addr["EQ_SNAP_INDEX"]           = A_EQ_SNAP_INDEX;
    pkg_addr["EQ_SNAP_DATA"]            = A_EQ_SNAP_DATA;
    pkg_addr["EQ_STATUS"]               = A_EQ_STATUS;
    pkg_addr["CFO_CTRL"]                = A_CFO_CTRL;
    pkg_addr["CFO_FREQ"]                = A_CFO_FREQ;
    pkg_addr["CFO_EST"]                 = A_CFO_EST;
    pkg_addr["CFO_EST_X"]               = A_CFO_EST_X;
    pkg_addr["CFO_EST_Y"]               = A_CFO_EST_Y;
    pkg_addr["CPR_CTRL"]                = A_CPR_CTRL;
    pkg_addr["DM_CTRL"]                 = A_DM_CTRL;
    pkg_addr["DM_SCALE"]                = A_DM_SCALE;
    pkg_addr["DM_SCALE_RD"]             = A_DM_SCALE_RD;
    pkg_addr["ACQ_CTRL"]                = A_ACQ_CTRL;
    pkg_addr["ACQ_STATUS"]              = A_ACQ_STATUS;
    pkg_addr["LOCK_CFG"]                = A_LOCK_CFG;
    pkg_addr["STATS_CTRL"]              = A_STATS_CTRL;
    pkg_addr["SNR_X"]                   = A_SNR_X;
    pkg_addr["SNR_Y"]                   = A_SNR_Y;
    pkg_addr["SLIP_X"]                  = A_SLIP_X;
    pkg_addr["SLIP_Y"]                  = A_SLIP_Y;
    pkg_addr["SING_COUNT"]              = A_SING_COUNT;
    pkg_addr["DROP_COUNT"]              = A_DROP_COUNT;
    pkg_addr["LOSS_COUNT"]              = A_LOSS_COUNT;
    pkg_addr["SNR_EST"]                 = A_SNR_EST;
    pkg_addr["STATS_CFO_X"]             = A_STATS_CFO_X;
    pkg_addr["STATS_CFO_Y"]             = A_STATS_CFO_Y;
    pkg_addr["STATS_LOCK"]              = A_STATS_LOCK;

    pkg_field["CTRL.ENABLE"]            = CTRL_ENABLE;
    pkg_field["CTRL.DP_RESET"]          = CTRL_DP_RESET;
    pkg_field["CTRL.AUTO_REACQ"]        = CTRL_AUTO_REACQ;
    pkg_field["CTRL.COMMIT"]            = CTRL_COMMIT;
    pkg_field["CTRL.ACQ_RESTART"]       = CTRL_ACQ_RESTART;
    pkg_field["STATUS.COMMIT_BUSY"]     = STATUS_COMMIT_BUSY;
    pkg_field["STATUS.SWAP_PENDING"]    = STATUS_SWAP_PENDING;
    pkg_field["STATUS.GEN_BUSY"]        = STATUS_GEN_BUSY;
    pkg_field["STATUS.SCAN_BUSY"]       = STATUS_SCAN_BUSY;
    pkg_field["STATUS.BANK"]            = STATUS_BANK;
    pkg_field["STATUS.EPOCH"]           = STATUS_EPOCH;
    pkg_field["STATUS.LOCK_X"]          = STATUS_LOCK_X;
    pkg_field["STATUS.LOCK_Y"]          = STATUS_LOCK_Y;
    pkg_field["STATUS.DP_ACTIVE"]       = STATUS_DP_ACTIVE;
    pkg_field["IRQ_STATUS.SAT"]         = IRQ_SAT;
    pkg_field["IRQ_STATUS.GB_OVERFLOW"] = IRQ_GB_OVERFLOW;
    pkg_field["IRQ_STATUS.CD_CLAMP"]    = IRQ_CD_CLAMP;
    pkg_field["IRQ_STATUS.LOCK_LOSS_X"] = IRQ_LOCK_LOSS_X;
    pkg_field["IRQ_STATUS.LOCK_LOSS_Y"] = IRQ_LOCK_LOSS_Y;
    pkg_field["IRQ_STATUS.SLIP_X"]      = IRQ_SLIP_X;
    pkg_field["IRQ_STATUS.SLIP_Y"]      = IRQ_SLIP_Y;
    pkg_field["IRQ_STATUS.SINGULAR"]    = IRQ_SINGULAR;
    pkg_field["IRQ_STATUS.LOCK_X"]      = IRQ_LOCK_X;
    pkg_field["IRQ_STATUS.LOCK_Y"]      = IRQ_LOCK_Y;
    pkg_field["IRQ_STATUS.SWAP_DONE"]   = IRQ_SWAP_DONE;
    pkg_field["IRQ_STATUS.GEN_DONE"]    = IRQ_GEN_DONE;
    pkg_field["IRQ_STATUS.SCAN_DONE"]   = IRQ_SCAN_DONE;
    pkg_field["IRQ_STATUS.COMMIT_DONE"] = IRQ_COMMIT_DONE;
    pkg_field["CD_CTRL.SRC"]            = CD_CTRL_SRC;
    pkg_field["CD_CTRL.WINDOW"]         = CD_CTRL_WINDOW;
    pkg_field["CD_CTRL.SCAN"]           = CD_CTRL_SCAN;
    pkg_field["CD_CTRL.GEN"]            = CD_CTRL_GEN;
    pkg_field["CD_CTRL.SWAP"]           = CD_CTRL_SWAP;
    pkg_field["CD_CTRL.SCAN_GO"]        = CD_CTRL_SCAN_GO;
    pkg_field["ACQ_CTRL.RUN"]           = ACQ_CTRL_RUN;
    pkg_field["ACQ_CTRL.KEEP_BANK"]     = ACQ_CTRL_KEEP_BANK;
    pkg_field["ACQ_CTRL.SETTLE"]        = ACQ_CTRL_SETTLE;
    pkg_field["ACQ_STATUS.STATE"]       = ACQ_STS_STATE;
    pkg_field["ACQ_STATUS.LOCK_X"]      = ACQ_STS_LOCK_X;
    pkg_field["ACQ_STATUS.LOCK_Y"]      = ACQ_STS_LOCK_Y;
    pkg_field["STATS_LOCK.STATE"]       = ACQ_STS_STATE;
    pkg_field["STATS_LOCK.LOCK_X"]      = ACQ_STS_LOCK_X;
    pkg_field["STATS_LOCK.LOCK_Y"]      = ACQ_STS_LOCK_Y;
    pkg_field["LOCK_CFG.THRESHOLD"]     = LOCK_CFG_THRESHOLD;
    pkg_field["LOCK_CFG.WINDOWS"]       = LOCK_CFG_WINDOWS;
    pkg_field["LOCK_CFG.RISE"]          = LOCK_CFG_RISE;
    pkg_field["STATS_CTRL.SNAP"]        = STATS_SNAP;
    pkg_field["STATS_CTRL.CLEAR"]       = STATS_CLEAR;
    pkg_field["EQ_SNAP_CTRL.TAKE"]      = EQ_SNAP_TAKE;
  endfunction

  // ---------------------------------------------------------------------------
  // Header table
  // ---------------------------------------------------------------------------
  typedef struct {
    string       name;
    int          addr;
    logic [31:0] reset;
    logic [31:0] rw_mask;
    logic [31:0] ro_mask;
    logic [31:0] other_mask;
  } hreg_t;

  hreg_t        hregs [string];
  int           hfield[string];
  logic  [31:0] hconst[string];
  int           hparam[string];

  function automatic void expect_int(string what, longint got, longint want);
    checks++;
    if (got != want) begin
      errors++;
      $error("%s: %0d (0x%0h), expected %0d (0x%0h)", what, got, got, want, want);
    end
  endfunction

  task automatic load_header(string path);
    int           fd;
    string        kind;
    string        name;
    string        field;
    string        access;
    int           shift;
    logic  [31:0] value;
    logic  [31:0] reset;
    int           code;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) break;
      case (kind)
        "PARAM": begin
          if ($fscanf(fd, "%s %d", name, shift) != 2) $fatal(1, "bad PARAM line");
          hparam[name] = shift;
        end
        "REG": begin
          if ($fscanf(fd, "%s %h %h", name, value, reset) != 3) $fatal(1, "bad REG line");
          hregs[name] = '{
              name: name,
              addr: int'(value),
              reset: reset,
              rw_mask: '0,
              ro_mask: '0,
              other_mask: '0
          };
        end
        "FIELD": begin
          if ($fscanf(fd, "%s %s %d %h %s", name, field, shift, value, access) != 5) begin
            $fatal(1, "bad FIELD line");
          end
          if (!hregs.exists(name)) $fatal(1, "field %s.%s of an unknown register", name, field);
          hfield[{name, ".", field}] = shift;
          if (access == "RW") hregs[name].rw_mask |= value;
          else if (access == "RO") hregs[name].ro_mask |= value;
          else hregs[name].other_mask |= value;
        end
        "CONST": begin
          if ($fscanf(fd, "%s %h", name, value) != 2) $fatal(1, "bad CONST line");
          hconst[name] = value;
        end
        default: $fatal(1, "unknown line kind %s", kind);
      endcase
    end
    $fclose(fd);
    if (hregs.num() == 0) $fatal(1, "no register in %s", path);
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic void check_package();
    string name;
    expect_int("header N", hparam["N"], N);
    expect_int("header EQ_TAPS", hparam["TAPS"], EQ_TAPS);
    expect_int("header WD", hparam["WD"], WD);
    expect_int("header WT", hparam["WT"], WT);
    expect_int("header WF", hparam["WF"], WF);
    expect_int("header WE", hparam["WE"], WE);

    foreach (pkg_addr[key]) begin
      name = key;
      checks++;
      if (!hregs.exists(name)) begin
        errors++;
        $error("package register %s missing from the header", name);
      end else begin
        expect_int({"address of ", name}, hregs[name].addr, pkg_addr[name]);
      end
    end
    foreach (hregs[key]) begin
      name = key;
      checks++;
      if (!pkg_addr.exists(name)) begin
        errors++;
        $error("header register %s missing from the package", name);
      end
    end
    foreach (pkg_field[key]) begin
      name = key;
      checks++;
      if (!hfield.exists(name)) begin
        errors++;
        $error("package field %s missing from the header", name);
      end else begin
        expect_int({"position of ", name}, hfield[name], pkg_field[name]);
      end
    end

    expect_int("ID value", hregs["ID"].reset, ID_VALUE);
    expect_int("VERSION value", hregs["VERSION"].reset, VERSION_VALUE);
    expect_int("SAT_BASE", hconst["SAT_BASE"], A_SAT_BASE);
    expect_int("SAT_COUNT", hconst["SAT_COUNT"], NSAT);
    expect_int("IRQ_COUNT", hconst["IRQ_COUNT"], NIRQ);
    expect_int("IRQ_ALL_MASK", hconst["IRQ_ALL_MASK"], (1 << NIRQ) - 1);
    expect_int("SAT_FE", hconst["SAT_FE"], SAT_FE);
    expect_int("SAT_FFT", hconst["SAT_FFT"], SAT_FFT);
    expect_int("SAT_CMUL", hconst["SAT_CMUL"], SAT_CMUL);
    expect_int("SAT_IFFT", hconst["SAT_IFFT"], SAT_IFFT);
    expect_int("SAT_IFO", hconst["SAT_IFO"], SAT_IFO);
    expect_int("SAT_TR", hconst["SAT_TR"], SAT_TR);
    expect_int("SAT_EQ", hconst["SAT_EQ"], SAT_EQ);
    expect_int("SAT_CFO", hconst["SAT_CFO"], SAT_CFO);
    expect_int("SAT_CPR", hconst["SAT_CPR"], SAT_CPR);
    expect_int("SAT_DEMAP", hconst["SAT_DEMAP"], SAT_DEMAP);
    expect_int("ACQ_STATE_IDLE", hconst["ACQ_STATE_IDLE"], ACQ_IDLE);
    expect_int("ACQ_STATE_SETTLE", hconst["ACQ_STATE_SETTLE"], ACQ_SETTLE);
    expect_int("ACQ_STATE_SCAN", hconst["ACQ_STATE_SCAN"], ACQ_SCAN);
    expect_int("ACQ_STATE_GEN", hconst["ACQ_STATE_GEN"], ACQ_GEN);
    expect_int("ACQ_STATE_BANK", hconst["ACQ_STATE_BANK"], ACQ_BANK);
    expect_int("ACQ_STATE_TRACK", hconst["ACQ_STATE_TRACK"], ACQ_TRACK);
    expect_int("ACQ_STATE_LOCKED", hconst["ACQ_STATE_LOCKED"], ACQ_LOCKED);
  endfunction

  // Registers written here have storage only, with no action on write
  function automatic bit plain_storage(hreg_t r);
    return r.rw_mask != 0 && r.ro_mask == 0 && r.other_mask == 0
        && r.name != "CTRL" && r.name != "CD_CTRL" && r.name != "IRQ_ENABLE"
        && r.name != "CD_WIN_INDEX" && r.name != "CD_WIN_DATA"
        && r.name != "EQ_TAP_INDEX" && r.name != "EQ_TAP_DATA" && r.name != "EQ_SNAP_INDEX";
  endfunction

  // Reset values are read in address order, since reading EQ_SNAP_DATA
  // advances EQ_SNAP_INDEX
  task automatic check_decode();
    logic  [31:0] data;
    hreg_t        by_addr[$];
    foreach (hregs[key]) by_addr.push_back(hregs[key]);
    by_addr.sort(r) with (r.addr);
    foreach (by_addr[i]) begin
      u_apb.read_check(AW'(by_addr[i].addr), by_addr[i].reset, {by_addr[i].name, " reset"});
    end
    for (int k = 0; k < NSAT; k++) begin
      u_apb.read_check(AW'(hconst["SAT_BASE"] + 4 * k), hconst["SAT_RESET"], $sformatf(
                       "SAT%0d reset", k));
    end

    // Writable fields hold what is written, other bits read 0
    foreach (hregs[key]) begin
      if (plain_storage(hregs[key])) begin
        u_apb.write(AW'(hregs[key].addr), '1);
        u_apb.read_check(AW'(hregs[key].addr), hregs[key].rw_mask, {key, " all ones"});
        u_apb.write(AW'(hregs[key].addr), '0);
        u_apb.read_check(AW'(hregs[key].addr), '0, {key, " all zeros"});
        u_apb.write(AW'(hregs[key].addr), hregs[key].reset);
      end
    end

    // Read-only fields refuse writes and keep their value
    foreach (hregs[key]) begin
      if (hregs[key].ro_mask != 0 && hregs[key].rw_mask == 0 && hregs[key].other_mask == 0) begin
        u_apb.write_error(AW'(hregs[key].addr), '1, 4'hF, {key, " read only"});
        u_apb.read(AW'(hregs[key].addr), data);
        expect_int({key, " after refused write"}, data, hregs[key].reset);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    string builddir;
    if (!$value$plusargs("builddir=%s", builddir)) $fatal(1, "no +builddir given");
    package_tables();
    load_header({builddir, "/header.txt"});

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    check_package();
    check_decode();

    report_result();
    $finish;
  end

endmodule
