// =============================================================================
// ib_regs_harness.svh : register file, APB requester and clock for tests
// =============================================================================

// The including test sets WATCHDOG_CYCLES and drives rd_data, bank_seen,
// epoch_seen and epoch_seen_valid. Every other status input starts at zero
// and is driven by the test where it matters.

localparam real CLK_PERIOD_NS = 3.125;

logic clk = 1'b0;
logic rst_n;
int   checks = 0;
int   errors = 0;

always #(CLK_PERIOD_NS / 2) clk = ~clk;

// -----------------------------------------------------------------------------
// Unit under test
// -----------------------------------------------------------------------------
logic                 psel;
logic                 penable;
logic                 pwrite;
logic     [   AW-1:0] paddr;
logic     [     31:0] pwdata;
logic     [      3:0] pstrb;
logic     [      2:0] pprot;
logic     [     31:0] prdata;
logic                 pready;
logic                 pslverr;
logic                 dp_rst_n;
dp_cfg_t              cfg;
logic                 epoch;
cd_cfg_t              cd_cfg;
acq_ctl_t             acq_ctl;
snr_ctl_t             snr_ctl;
logic                 bank;
coef_wr_t             host_wr;
logic                 rd_pol;
logic     [LOG2N-1:0] rd_index;
logic     [ 2*WF-1:0] rd_data;
logic                 swap_pending;
logic                 gen_start;
logic                 scan_start;
logic     [     15:0] scan_disp = '0;
eq_taps_t             taps_out;
eq_taps_t             taps_in = '0;
logic                 epoch_seen;
logic                 epoch_seen_valid;
logic                 bank_seen;
satword_t [ NSAT-1:0] sat = '0;
logic     [ NSAT-1:0] sat_valid = '0;
fe_sts_t              fe_sts = '0;
cd_sts_t              cd_sts = '0;
tr_sts_t              tr_sts = '0;
eq_sts_t              eq_sts = '0;
cfo_sts_t             cfo_sts = '0;
cpr_sts_t             cpr_sts = '0;
snr_sts_t             snr_sts = '0;
logic                 irq;

ib_regs u_dut (
  .i_clk             (clk),
  .i_rst_n           (rst_n),
  .i_psel            (psel),
  .i_penable         (penable),
  .i_pwrite          (pwrite),
  .i_paddr           (paddr),
  .i_pwdata          (pwdata),
  .i_pstrb           (pstrb),
  .i_pprot           (pprot),
  .o_prdata          (prdata),
  .o_pready          (pready),
  .o_pslverr         (pslverr),
  .o_dp_rst_n        (dp_rst_n),
  .o_cfg             (cfg),
  .o_epoch           (epoch),
  .o_cd_cfg          (cd_cfg),
  .o_acq_ctl         (acq_ctl),
  .o_snr_ctl         (snr_ctl),
  .o_bank            (bank),
  .o_host_wr         (host_wr),
  .o_rd_pol          (rd_pol),
  .o_rd_index        (rd_index),
  .i_rd_data         (rd_data),
  .o_swap_pending    (swap_pending),
  .o_gen_start       (gen_start),
  .o_scan_start      (scan_start),
  .i_scan_disp       (scan_disp),
  .o_taps            (taps_out),
  .i_taps            (taps_in),
  .i_epoch_seen      (epoch_seen),
  .i_epoch_seen_valid(epoch_seen_valid),
  .i_bank_seen       (bank_seen),
  .i_sat             (sat),
  .i_sat_valid       (sat_valid),
  .i_fe_sts          (fe_sts),
  .i_cd_sts          (cd_sts),
  .i_tr_sts          (tr_sts),
  .i_eq_sts          (eq_sts),
  .i_cfo_sts         (cfo_sts),
  .i_cpr_sts         (cpr_sts),
  .i_snr_sts         (snr_sts),
  .o_irq             (irq)
);

ib_apb_bfm #(
  .AW(AW)
) u_apb (
  .i_clk    (clk),
  .i_rst_n  (rst_n),
  .o_psel   (psel),
  .o_penable(penable),
  .o_pwrite (pwrite),
  .o_paddr  (paddr),
  .o_pwdata (pwdata),
  .o_pstrb  (pstrb),
  .o_pprot  (pprot),
  .i_prdata (prdata),
  .i_pready (pready),
  .i_pslverr(pslverr)
);

ib_watchdog #(
  .IDLE_CYCLES (0),
  .TOTAL_CYCLES(WATCHDOG_CYCLES)
) u_watchdog (
  .i_clk     (clk),
  .i_progress(1'b1)
);

// -----------------------------------------------------------------------------
// Result
// -----------------------------------------------------------------------------
// The test passes only if some check ran and none failed
function automatic void report_result();
  checks += u_apb.checks;
  errors += u_apb.errors;
  $display("%0d checks, %0d errors", checks, errors);
  if (errors == 0 && checks > 0) $display("TEST PASSED");
  else $display("TEST FAILED");
endfunction
