// =============================================================================
// ib_tr_harness.svh : timing recovery unit and its clock schedule
// =============================================================================

// Included in the body of the timing recovery testbenches after the packages
// are imported, with the parameters of the replay harness declared first.
// The script of each seed stands in the folder seedS of the build folder.

`include "ib_replay_harness.svh"

localparam int DATA_BITS  = NPOL * P * 2 * WE;
localparam int SPEC_BITS  = NPOL * N * 2 * WD;
localparam int SCHED_BITS = 16 + DATA_BITS + SPEC_BITS;
localparam int CFG_BITS   = $bits(tr_cfg_t);
localparam int MAX_CFGS   = 64;

// -----------------------------------------------------------------------------
// Unit under test
// -----------------------------------------------------------------------------
logic                            rst_n = 1'b0;
logic                            valid = 1'b0;
ce_t      [NPOL-1:0][P-1:0]      data = '0;
side_t                           side = '0;
logic                            spec_valid = 1'b0;
cd_t      [NPOL-1:0][N-1:0]      spec = '0;
tr_cfg_t                         cfg = '0;
logic                            epoch = 1'b0;
acq_ctl_t                        acq = '0;
logic                            out_valid;
cinterp_t [NPOL-1:0][S-1:0][1:0] out_data;
side_t                           out_side;
satword_t                        out_sat;
tr_sts_t                         sts;

ib_tr u_dut (
    .i_clk       (clk),
    .i_rst_n     (1'b1),
    .i_dp_rst_n  (rst_n),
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

// -----------------------------------------------------------------------------
// Schedule
// -----------------------------------------------------------------------------
// One line of sched.hex per clock: reset, valid, side epoch, side bank,
// pending epoch, spectrum valid, loop run and loop restart from bit 0, the
// entry of cfg.hex in bits 8 to 14, lock of both polarizations in bit 15,
// then the input word and the spectrum.
logic [SCHED_BITS-1:0] sched     [MAX_CYCLES];
logic [  CFG_BITS-1:0] cfg_table [  MAX_CFGS];

task automatic open_seed_folder();
  int seed;
  if (!$value$plusargs("seed=%d", seed)) $fatal(1, "%s: no +seed", TB_NAME);
  builddir = $sformatf("%s/seed%0d", builddir, seed);
endtask

task automatic read_schedule(int n_cfgs);
  $readmemh(path("sched.hex"), sched, 0, n_cycles - 1);
  $readmemh(path("cfg.hex"), cfg_table, 0, n_cfgs - 1);
  cfg = cfg_table[0];
endtask

task automatic drive_cycle(int cycle);
  logic [SCHED_BITS-1:0] line = sched[cycle];
  rst_n       = line[0];
  valid       = line[1];
  side.epoch  = line[2];
  side.bank   = line[3];
  epoch       = line[4];
  spec_valid  = line[5];
  acq.run     = line[6];
  acq.restart = line[7];
  acq.lock    = {NPOL{line[15]}};
  cfg         = cfg_table[line[14:8]];
  data        = line[16+:DATA_BITS];
  spec        = line[16+DATA_BITS+:SPEC_BITS];
endtask
