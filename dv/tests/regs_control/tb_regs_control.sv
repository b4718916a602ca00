// =============================================================================
// tb_regs_control.sv : commit, resets, bank swap and windows
// =============================================================================

module tb_regs_control;

  import ib_pkg::*;
  import ib_regs_pkg::*;
  import ib_regs_model_pkg::*;

  localparam int CMUL_STAGE = 6;  // blocks from the commutator to the multiplier
  localparam int CHAIN_STAGES = 24;  // blocks from the commutator to the demapper
  localparam int WATCHDOG_CYCLES = 200000;

  `include "ib_regs_harness.svh"

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Datapath stand-in
  // ---------------------------------------------------------------------------
  // Blocks stamped with bank and epoch travel down a pipeline while flow is
  // set. The multiplier reports the tag of its last block, the end of the
  // chain the epoch of each block. In datapath reset the pipeline empties and
  // the multiplier's tag follows the bank, as ib_cmul does.
  bit                       flow = 1'b0;
  logic  [CHAIN_STAGES-1:0] stage_valid;
  side_t                    stage_side  [CHAIN_STAGES];

  // Sampled on the falling edge, so the stand-in never races the unit's flops
  always @(negedge clk) begin
    if (!rst_n || !dp_rst_n) begin
      stage_valid      <= '0;
      bank_seen        <= bank;
      epoch_seen_valid <= 1'b0;
      epoch_seen       <= 1'b0;
    end else begin
      stage_valid[0] <= flow;
      stage_side[0]  <= '{bank: bank, epoch: epoch};
      for (int s = 1; s < CHAIN_STAGES; s++) begin
        stage_valid[s] <= stage_valid[s-1];
        stage_side[s]  <= stage_side[s-1];
      end
      if (stage_valid[CMUL_STAGE]) bank_seen <= stage_side[CMUL_STAGE].bank;
      epoch_seen_valid <= stage_valid[CHAIN_STAGES-1];
      epoch_seen       <= stage_side[CHAIN_STAGES-1].epoch;
    end
  end

  // Coefficient banks of the multiplier
  logic [2*WF-1:0] coef_bank[2][NPOL][N];

  always @(negedge clk) begin
    if (host_wr.valid)
      coef_bank[host_wr.bank][host_wr.pol][host_wr.index] <= {host_wr.im, host_wr.re};
  end

  assign rd_data = coef_bank[!bank][rd_pol][rd_index];

  // Equalizer taps carry the cycle number, so a torn snapshot shows
  always @(posedge clk) begin
    for (int f = 0; f < 4; f++) begin
      for (int t = 0; t < EQ_TAPS_MAX; t++) taps_in[f][t] <= {16'(cycle), 16'(f * 32 + t)};
    end
  end

  // Output pulses
  int       host_writes = 0;
  int       gen_starts = 0;
  coef_wr_t last_write;

  always @(negedge clk) begin
    if (host_wr.valid) begin
      host_writes++;
      last_write = host_wr;
    end
    if (gen_start) gen_starts++;
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic void expect_value(string what, longint got, longint want);
    checks++;
    if (got != want) begin
      errors++;
      $error("%s: got 0x%0h, expected 0x%0h", what, got, want);
    end
  endfunction

  typedef struct {
    dp_cfg_t  cfg;
    logic     epoch;
    logic     bank;
    cd_cfg_t  cd_cfg;
    eq_taps_t taps;
    logic     dp_rst_n;
    int       host_writes;
    int       gen_starts;
  } visible_t;

  function automatic visible_t visible();
    return
    '{
        cfg: cfg,
        epoch: epoch,
        bank: bank,
        cd_cfg: cd_cfg,
        taps: taps_out,
        dp_rst_n: dp_rst_n,
        host_writes: host_writes,
        gen_starts: gen_starts
    }
    ;
  endfunction

  function automatic void expect_unchanged(string what, visible_t prior);
    visible_t now;
    now = visible();
    checks++;
    if (now != prior) begin
      errors++;
      $error("%s: refused access changed the outputs", what);
    end
  endfunction

  // A refused write, with its staging and readback unchanged as well
  task automatic refused(string what, logic [11:0] addr, logic [31:0] data,
                         logic [3:0] strb = 4'hF);
    visible_t        prior;
    logic     [31:0] stage_before;
    logic     [31:0] stage_after;
    prior = visible();
    u_apb.read(addr, stage_before);
    u_apb.write_error(addr, data, strb, what);
    u_apb.idle(2);
    expect_unchanged(what, prior);
    if (addr != A_CD_WIN_DATA && addr != A_EQ_TAP_DATA && addr != A_EQ_SNAP_DATA) begin
      u_apb.read(addr, stage_after);
      expect_value({what, ": register readback"}, stage_after, stage_before);
    end
  endtask

  task automatic read_field(logic [11:0] addr, int bit_index, output logic value);
    logic [31:0] data;
    u_apb.read(addr, data);
    value = data[bit_index];
  endtask

  task automatic expect_status(string what, int bit_index, logic want);
    logic value;
    read_field(A_STATUS, bit_index, value);
    expect_value({what, ": STATUS bit"}, value, want);
  endtask

  task automatic expect_irq_clear(string what, int bit_index, logic want);
    logic value;
    read_field(A_IRQ_STATUS, bit_index, value);
    expect_value({what, ": IRQ_STATUS bit"}, value, want);
    u_apb.write(A_IRQ_STATUS, 32'h3FFF);
  endtask

  task automatic wait_status_clear(int bit_index, int limit);
    logic value;
    for (int k = 0; k < limit; k++) begin
      read_field(A_STATUS, bit_index, value);
      if (!value) return;
    end
    checks++;
    errors++;
    $error("STATUS bit %0d did not clear", bit_index);
  endtask

  task automatic chip_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  task automatic commit_cases();
    visible_t        prior;
    logic     [31:0] data;
    dp_cfg_t         pending_cfg;

    // Disabled: applied at once, no epoch change
    u_apb.write(A_FE_SKEW, 32'h0102_0304);
    u_apb.write(A_CTRL, 32'(1 << CTRL_COMMIT));
    expect_value("disabled commit: epoch", epoch, 0);
    expect_value("disabled commit: skew", cfg.fe.skew, {4'h1, 4'h2, 4'h3, 4'h4});
    expect_status("disabled commit", STATUS_COMMIT_BUSY, 0);
    expect_irq_clear("disabled commit done", IRQ_COMMIT_DONE, 1);

    // In DP_RESET: applied at once
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_DP_RESET)));
    u_apb.write(A_FE_SKEW, 32'h0506_0708);
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_DP_RESET) | (1 << CTRL_COMMIT)));
    expect_value("commit in DP_RESET: epoch", epoch, 0);
    expect_value("commit in DP_RESET: skew", cfg.fe.skew, {4'h5, 4'h6, 4'h7, 4'h8});
    expect_value("commit in DP_RESET: o_dp_rst_n", dp_rst_n, 0);
    expect_status("commit in DP_RESET", STATUS_COMMIT_BUSY, 0);

    // Enabled, blocks held back: the commit travels
    flow = 1'b0;
    u_apb.write(A_CTRL, 32'(1 << CTRL_ENABLE));
    expect_value("enable: o_dp_rst_n", dp_rst_n, 1);
    u_apb.write(A_IRQ_STATUS, 32'h3FFF);
    u_apb.write(A_EQ_CTRL, 32'h0060_CA01);
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_COMMIT)));
    expect_value("travelling commit: epoch", epoch, 1);
    expect_value("travelling commit: pending", cfg.eq.freeze, 1);
    expect_status("travelling commit", STATUS_COMMIT_BUSY, 1);
    expect_irq_clear("travelling commit not done", IRQ_COMMIT_DONE, 0);

    // Refused while travelling, with no side effect
    u_apb.write(A_EQ_CTRL, 32'h0060_CA00);
    pending_cfg = cfg;
    refused("second commit", A_CTRL,
            32'((1 << CTRL_ENABLE) | (1 << CTRL_COMMIT) | (1 << CTRL_AUTO_REACQ)));
    expect_value("second commit: pending kept", cfg, pending_cfg);
    u_apb.read(A_CTRL, data);
    expect_value("second commit: AUTO_REACQ not written", data[CTRL_AUTO_REACQ], 0);

    // Blocks flow: old-epoch blocks first, then the new epoch completes it
    flow = 1'b1;
    repeat (CHAIN_STAGES / 2) @(posedge clk);
    expect_status("commit half way", STATUS_COMMIT_BUSY, 1);
    wait_status_clear(STATUS_COMMIT_BUSY, CHAIN_STAGES);
    expect_irq_clear("commit done", IRQ_COMMIT_DONE, 1);
    u_apb.read(A_EPOCH, data);
    expect_value("EPOCH after commit", data[1:0], 2'b11);

    // The next commit is accepted again
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_COMMIT)));
    expect_value("third commit: epoch", epoch, 0);
    expect_value("third commit: pending", cfg.eq.freeze, 0);
    wait_status_clear(STATUS_COMMIT_BUSY, CHAIN_STAGES);

    // PSTRB without the COMMIT byte does not commit
    u_apb.write(A_FE_SKEW, 32'h0);
    prior = visible();
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_COMMIT)), 4'b0001);
    expect_value("commit without its strobe: epoch", epoch, prior.epoch);
    expect_value("commit without its strobe: skew", cfg.fe.skew, prior.cfg.fe.skew);
  endtask

  // Datapath reset with a commit in flight and a swap pending
  task automatic dp_reset_in_flight();
    flow = 1'b0;
    u_apb.write(A_CTRL, 32'(1 << CTRL_ENABLE));
    u_apb.write(A_IRQ_STATUS, 32'h3FFF);
    u_apb.write(A_FE_SKEW, 32'h0A0B_0C0D);
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_COMMIT)));
    u_apb.write(A_CD_CTRL, 32'(1 << CD_CTRL_SWAP));
    expect_status("prior DP_RESET", STATUS_COMMIT_BUSY, 1);
    expect_status("prior DP_RESET", STATUS_SWAP_PENDING, 1);

    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_DP_RESET)));
    expect_value("DP_RESET: o_dp_rst_n", dp_rst_n, 0);
    expect_status("DP_RESET clears commit", STATUS_COMMIT_BUSY, 0);
    expect_status("DP_RESET clears swap", STATUS_SWAP_PENDING, 0);
    expect_value("DP_RESET keeps pending", cfg.fe.skew, {4'hA, 4'hB, 4'hC, 4'hD});
    u_apb.read_check(A_IRQ_STATUS, 32'((1 << IRQ_COMMIT_DONE) | (1 << IRQ_SWAP_DONE)),
                     "done bits after DP_RESET");
    u_apb.write(A_IRQ_STATUS, 32'h3FFF);

    // Window into the equalizer in reset
    refused("snapshot in DP_RESET", A_EQ_SNAP_CTRL, 32'(1 << EQ_SNAP_TAKE));

    // Release, and commit in the very next transfer
    flow = 1'b0;
    u_apb.write(A_CTRL, 32'(1 << CTRL_ENABLE));
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_COMMIT)));
    expect_status("commit after release", STATUS_COMMIT_BUSY, 1);
    flow = 1'b1;
    wait_status_clear(STATUS_COMMIT_BUSY, CHAIN_STAGES);

    // Disable has the same effect on a travelling commit
    flow = 1'b0;
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_COMMIT)));
    u_apb.write(A_CTRL, 32'h0);
    expect_status("disable clears commit", STATUS_COMMIT_BUSY, 0);
    u_apb.write(A_CTRL, 32'(1 << CTRL_ENABLE));
    flow = 1'b1;
  endtask

  // Chip reset in mid traffic, with an access held across the release
  task automatic chip_reset_mid_traffic();
    logic    [31:0] rdata;
    bit             slverr;
    int             held;
    dp_cfg_t        reset_cfg;
    words_t         reset_words;

    flow = 1'b0;
    u_apb.write(A_CTRL, 32'(1 << CTRL_ENABLE));
    u_apb.write(A_DM_SCALE, 32'h0000_2000);
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_COMMIT)));
    u_apb.write(A_CD_CTRL, 32'(1 << CD_CTRL_SWAP));
    u_apb.write(A_EQ_TAP_DATA, 32'h1234_5678);

    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    fork
      begin
        repeat (5) @(posedge clk);
        rst_n <= 1'b1;
      end
      u_apb.transfer_across_reset(1'b0, A_ID, '0, rdata, slverr, held);
    join
    expect_value("read held across reset: data", rdata, ID_VALUE);
    expect_value("read held across reset: PSLVERR", slverr, 0);

    foreach (regs[i]) if (regs[i].shadow) reset_words[regs[i].name] = regs[i].reset;
    reset_cfg = expected_cfg(reset_words);
    expect_value("chip reset: o_cfg", cfg, reset_cfg);
    expect_value("chip reset: o_bank", bank, 0);
    expect_value("chip reset: o_epoch", epoch, 0);
    expect_value("chip reset: o_dp_rst_n", dp_rst_n, 0);
    expect_value("chip reset: o_taps", taps_out, '0);
    u_apb.read_check(A_STATUS, 32'h0, "STATUS after chip reset");
    u_apb.read_check(A_DM_SCALE, 32'h0000_1000, "DM_SCALE after chip reset");

    // A write held across the release takes effect
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    fork
      begin
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end
      u_apb.transfer_across_reset(1'b1, A_CTRL, 32'(1 << CTRL_ENABLE), rdata, slverr, held);
    join
    expect_value("write held across reset: PSLVERR", slverr, 0);
    expect_value("write held across reset: o_dp_rst_n", dp_rst_n, 1);
    flow = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Coefficient window and bank swap
  // ---------------------------------------------------------------------------
  task automatic coefficient_cases();
    logic [31:0] data;
    int          writes;

    u_apb.write(A_CTRL, 32'(1 << CTRL_ENABLE));
    u_apb.write(A_CD_CTRL, 32'h0);
    u_apb.write(A_IRQ_STATUS, 32'h3FFF);
    flow = 1'b1;

    // Host writes with auto-increment, into the inactive bank
    u_apb.write(A_CD_WIN_INDEX, 32'(N - 2) | (32'(1) << 16));
    writes = host_writes;
    u_apb.write(A_CD_WIN_DATA, {16'hFFFF, 16'h0005});
    u_apb.idle(1);
    expect_value("window write: o_host_wr bank", last_write.bank, !bank);
    expect_value("window write: o_host_wr pol", last_write.pol, 1);
    expect_value("window write: o_host_wr index", last_write.index, N - 2);
    expect_value("window write: o_host_wr re", last_write.re, 5);
    expect_value("window write: o_host_wr im", $signed(last_write.im), -1);
    u_apb.write(A_CD_WIN_DATA, {16'h0002, 16'hFFFD});
    u_apb.read_check(A_CD_WIN_INDEX, 32'h0, "index wraps to the other polarization");
    u_apb.write(A_CD_WIN_DATA, {16'h0003, 16'h0004});
    u_apb.idle(1);
    expect_value("window writes counted", host_writes - writes, 3);

    // Read back through the window, one entry with a partial write
    u_apb.write(A_CD_WIN_INDEX, 32'(N - 1) | (32'(1) << 16));
    u_apb.read_check(A_CD_WIN_DATA, {16'h0002, 16'hFFFD}, "window read");
    u_apb.write(A_CD_WIN_DATA, 32'h0001_0000, 4'b0100);
    u_apb.write(A_CD_WIN_INDEX, 32'(N - 1) | (32'(1) << 16));
    u_apb.read_check(A_CD_WIN_DATA, {16'h0001, 16'hFFFD}, "partial window write");
    u_apb.read_check(A_CD_WIN_INDEX, 32'(N - 1) | (32'(1) << 16), "index not advanced by reads");
    writes = host_writes;
    u_apb.write(A_CD_WIN_DATA, 32'h0, 4'b0000);
    u_apb.idle(1);
    u_apb.read_check(A_CD_WIN_INDEX, 32'(N - 1) | (32'(1) << 16), "no strobe, no advance");
    expect_value("no strobe, no write", host_writes, writes);
    refused("index out of range", A_CD_WIN_INDEX, 32'(N));

    // Host swap; the bank is locked until the multiplier sees the new tag
    flow = 1'b0;
    u_apb.write(A_CD_CTRL, 32'(1 << CD_CTRL_SWAP));
    expect_value("host swap: o_bank", bank, 1);
    expect_status("host swap", STATUS_SWAP_PENDING, 1);
    refused("window write during swap", A_CD_WIN_DATA, 32'h1);
    refused("SRC change during swap", A_CD_CTRL, 32'(1 << CD_CTRL_SRC));
    refused("second swap", A_CD_CTRL, 32'(1 << CD_CTRL_SWAP));
    u_apb.write(A_CD_CTRL, 32'(1 << CD_CTRL_WINDOW));
    u_apb.read_check(A_CD_CTRL, 32'(1 << CD_CTRL_WINDOW), "WINDOW written during swap");
    expect_irq_clear("swap not done", IRQ_SWAP_DONE, 0);

    // A generator request while a swap is pending is dropped
    @(posedge clk);
    cd_sts.swap_req <= 1'b1;
    @(posedge clk);
    cd_sts.swap_req <= 1'b0;
    u_apb.idle(1);
    expect_value("generator request during a swap: o_bank", bank, 1);
    flow = 1'b1;
    wait_status_clear(STATUS_SWAP_PENDING, CMUL_STAGE + 4);
    expect_irq_clear("swap done", IRQ_SWAP_DONE, 1);
    u_apb.write(A_CD_WIN_INDEX, 32'(N - 2) | (32'(1) << 16));
    u_apb.read_check(A_CD_WIN_DATA, 32'h0, "reads follow the inactive bank");

    // Generator start refusals
    refused("GEN with SRC host", A_CD_CTRL, 32'(1 << CD_CTRL_GEN));
    refused("GEN with SWAP", A_CD_CTRL,
            32'((1 << CD_CTRL_GEN) | (1 << CD_CTRL_SWAP) | (1 << CD_CTRL_SRC)));

    // Generator owns the bank
    u_apb.write(A_CD_CTRL, 32'((1 << CD_CTRL_SRC) | (1 << CD_CTRL_GEN)));
    u_apb.idle(1);
    expect_value("generator started", gen_starts, 1);
    expect_value("o_cd_cfg.src_gen", cd_cfg.src_gen, 1);
    cd_sts.gen_busy <= 1'b1;
    u_apb.idle(1);
    refused("window write with SRC generator", A_CD_WIN_DATA, 32'h1);
    refused("SRC change while generator busy", A_CD_CTRL, 32'h0);
    refused("host swap while generator busy", A_CD_CTRL,
            32'((1 << CD_CTRL_SWAP) | (1 << CD_CTRL_SRC)));
    refused("GEN while generator busy", A_CD_CTRL, 32'((1 << CD_CTRL_GEN) | (1 << CD_CTRL_SRC)));

    // The scan holds SRC as well
    cd_sts.gen_busy  <= 1'b0;
    cd_sts.scan_busy <= 1'b1;
    u_apb.idle(1);
    refused("SRC change while the scan runs", A_CD_CTRL, 32'h0);
    refused("host swap while the scan runs", A_CD_CTRL,
            32'((1 << CD_CTRL_SWAP) | (1 << CD_CTRL_SRC)));
    refused("GEN while the scan runs", A_CD_CTRL, 32'((1 << CD_CTRL_GEN) | (1 << CD_CTRL_SRC)));
    refused("SCAN_GO while the scan runs", A_CD_CTRL,
            32'((1 << CD_CTRL_SCAN_GO) | (1 << CD_CTRL_SRC)));
    cd_sts.scan_busy <= 1'b0;
    cd_sts.gen_busy  <= 1'b1;
    u_apb.idle(1);

    // Generator swap request, then done
    flow = 1'b0;
    @(posedge clk);
    cd_sts.swap_req <= 1'b1;
    @(posedge clk);
    cd_sts.swap_req <= 1'b0;
    cd_sts.gen_busy <= 1'b0;
    cd_sts.gen_done <= 1'b1;
    @(posedge clk);
    cd_sts.gen_done <= 1'b0;
    expect_value("generator swap: o_bank", bank, 0);
    expect_status("generator swap", STATUS_SWAP_PENDING, 1);
    refused("SRC change while generator swap pending", A_CD_CTRL, 32'h0);
    expect_irq_clear("generator done", IRQ_GEN_DONE, 1);
    flow = 1'b1;
    wait_status_clear(STATUS_SWAP_PENDING, CMUL_STAGE + 4);

    // Host swap in the same clock as a generator request is refused
    u_apb.write(A_IRQ_STATUS, 32'h3FFF);
    flow = 1'b0;
    fork
      u_apb.write_error(A_CD_CTRL, 32'((1 << CD_CTRL_SWAP) | (1 << CD_CTRL_SRC)), 4'hF,
                        "host swap with a generator request");
      begin
        @(posedge clk);
        cd_sts.swap_req <= 1'b1;
        @(posedge clk);
        cd_sts.swap_req <= 1'b0;
      end
    join
    flow = 1'b1;
    wait_status_clear(STATUS_SWAP_PENDING, CMUL_STAGE + 4);
    expect_value("one swap only", bank, 1);

    // Disabled: a swap completes at once
    u_apb.write(A_CD_CTRL, 32'h0);
    u_apb.write(A_CTRL, 32'h0);
    u_apb.write(A_IRQ_STATUS, 32'h3FFF);
    u_apb.write(A_CD_CTRL, 32'(1 << CD_CTRL_SWAP));
    expect_value("disabled swap: o_bank", bank, 0);
    expect_status("disabled swap", STATUS_SWAP_PENDING, 0);
    expect_irq_clear("disabled swap done", IRQ_SWAP_DONE, 1);
    u_apb.write(A_CD_WIN_INDEX, 32'h5);
    u_apb.write(A_CD_WIN_DATA, 32'h0001_0001);
    u_apb.write(A_CD_WIN_INDEX, 32'h5);
    u_apb.read_check(A_CD_WIN_DATA, 32'h0001_0001, "window write while disabled");
    u_apb.write(A_CTRL, 32'(1 << CTRL_ENABLE));
  endtask

  // ---------------------------------------------------------------------------
  // Tap window and snapshot
  // ---------------------------------------------------------------------------
  task automatic tap_cases();
    logic [31:0] data;
    logic [15:0] stamp;
    int          start;

    u_apb.write(A_CTRL, 32'(1 << CTRL_ENABLE));
    flow = 1'b1;

    // Load through the window with auto-increment across filters
    u_apb.write(A_EQ_TAP_INDEX, 32'(EQ_TAPS - 1));
    u_apb.write(A_EQ_TAP_DATA, 32'hAAAA_0001);
    u_apb.write(A_EQ_TAP_DATA, 32'hBBBB_0002);
    u_apb.read_check(A_EQ_TAP_INDEX, 32'h0000_0101, "tap index wraps to the next filter");
    expect_value("o_taps xx last", {taps_out[0][EQ_TAPS-1][1], taps_out[0][EQ_TAPS-1][0]},
                 32'hAAAA_0001);
    expect_value("o_taps xy first", {taps_out[1][0][1], taps_out[1][0][0]}, 32'hBBBB_0002);
    u_apb.write(A_EQ_TAP_INDEX, 32'h0000_0100);
    u_apb.write(A_EQ_TAP_DATA, 32'h0000_00CC, 4'b0001);
    u_apb.write(A_EQ_TAP_INDEX, 32'h0000_0100);
    u_apb.read_check(A_EQ_TAP_DATA, 32'hBBBB_00CC, "partial tap write");
    refused("tap index out of range", A_EQ_TAP_INDEX, 32'(EQ_TAPS));
    refused("snapshot index out of range", A_EQ_SNAP_INDEX, 32'(EQ_TAPS) | 32'h300);

    // Locked while a commit with LOAD_TAPS travels
    flow = 1'b0;
    u_apb.write(A_EQ_CTRL, 32'h0060_CA02);
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_COMMIT)));
    refused("tap write during load", A_EQ_TAP_DATA, 32'h1);
    u_apb.write(A_EQ_TAP_INDEX, 32'h0);
    u_apb.write(A_EQ_TAP_DATA, 32'h0, 4'b0000);
    flow = 1'b1;
    wait_status_clear(STATUS_COMMIT_BUSY, CHAIN_STAGES);
    u_apb.write(A_EQ_TAP_DATA, 32'h1);

    // Plain commit does not lock the window
    flow = 1'b0;
    u_apb.write(A_EQ_CTRL, 32'h0060_CA00);
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_COMMIT)));
    expect_status("plain commit travels", STATUS_COMMIT_BUSY, 1);
    u_apb.write(A_EQ_TAP_DATA, 32'h2);
    flow = 1'b1;
    wait_status_clear(STATUS_COMMIT_BUSY, CHAIN_STAGES);

    // Snapshot is taken in one clock
    start = cycle;
    u_apb.write(A_EQ_SNAP_CTRL, 32'(1 << EQ_SNAP_TAKE));
    u_apb.idle(3);
    u_apb.write(A_EQ_SNAP_INDEX, 32'h0);
    u_apb.read(A_EQ_SNAP_DATA, data);
    stamp = data[31:16];
    checks++;
    if (int'(stamp) < start || int'(stamp) > start + 3) begin
      errors++;
      $error("snapshot stamp %0d outside the TAKE transfer at %0d", stamp, start);
    end
    for (int f = 0; f < 4; f++) begin
      for (int t = 0; t < EQ_TAPS; t++) begin
        if (f == 0 && t == 0) continue;
        u_apb.read(A_EQ_SNAP_DATA, data);
        expect_value($sformatf("snapshot [%0d][%0d]", f, t), data, {stamp, 16'(f * 32 + t)});
      end
    end
    u_apb.read_check(A_EQ_SNAP_INDEX, 32'h0, "snapshot index wraps after all filters");
    refused("write to the snapshot data", A_EQ_SNAP_DATA, 32'h0);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    build_table();
    cd_sts = '0;
    foreach (coef_bank[b, p, i]) coef_bank[b][p][i] = '0;

    chip_reset(4);
    commit_cases();
    dp_reset_in_flight();
    chip_reset_mid_traffic();
    chip_reset(2);
    coefficient_cases();
    tap_cases();

    report_result();
    $finish;
  end

endmodule
