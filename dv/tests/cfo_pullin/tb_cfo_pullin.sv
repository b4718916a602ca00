// =============================================================================
// tb_cfo_pullin.sv : CFO estimator and loop against the model and channel
// =============================================================================

`define IB_SYM_CFO

module tb_cfo_pullin;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  localparam string TB_NAME = "tb_cfo_pullin";
  localparam int MAX_CYCLES = (N == 64) ? 60000 : 8000;
  localparam bit FEED_WORDS = 1'b1;
  localparam int MAX_EST = 256;
  localparam int MAX_CHECK = 64;
  localparam int BAUD_MHZ = 60000;

  `include "ib_sym_harness.svh"

  // ---------------------------------------------------------------------------
  // Script
  // ---------------------------------------------------------------------------
  // Control bits: reset, valid, side epoch, pending epoch, CMA met,
  // singularity, restart, run, freeze and preset from bit 0, the gain in
  // bits 12 to 15, the average in 16 to 19 and the preset frequency in 32 to 63
  logic [63:0] control_mem[MAX_CYCLES];
  logic [31:0] freq_mem   [MAX_CYCLES];
  logic [63:0] est_mem    [   MAX_EST];
  logic [95:0] check_mem  [ MAX_CHECK];
  int          n_freq;
  int          n_est;
  int          n_check;

  task automatic read_script();
    read_sizes("sizes.txt", {MAX_CYCLES, 0, 0, MAX_EST, MAX_CHECK});
    n_freq  = sizes[2];
    n_est   = sizes[3];
    n_check = sizes[4];
    $readmemh(path("ctrl.hex"), control_mem);
    $readmemh(path("data.hex"), data_mem);
    $readmemh(path("freq.hex"), freq_mem);
    $readmemh(path("est.hex"), est_mem);
    $readmemh(path("check.hex"), check_mem);
  endtask

  // The CFO run level stands in for the sequencer: it rises in the clock
  // after a CMA pulse and falls in the clock after a restart
  logic cma_seen = 1'b0;

  task automatic drive_unit(int cycle);
    logic [63:0] c = control_mem[cycle];
    drive_control({c[3], 1'b0, c[2:0]});
    cma_met     = c[4];
    singular    = c[5];
    acq.restart = c[6];
    acq.run     = c[7];
    acq.cfo_run = c[7] && cma_seen;
    cma_seen    = (cma_seen || c[4]) && !c[6] && c[0];
    cfg.freeze  = c[8];
    cfg.gear    = 1'b0;
    cfg.preset  = c[9];
    cfg.gain    = c[15:12];
    cfg.avg     = c[19:16];
    cfg.freq    = c[63:32];
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int words = 0;
  int estimates = 0;
  int next_check = 0;

  function automatic int mhz(logic signed [31:0] turns);
    return int'(real'(turns) / 4294967296.0 * real'(BAUD_MHZ));
  endfunction

  // Frequency of the word taken in the previous clock, and the channel
  // offset at the scheduled words
  function automatic void check_word();
    logic signed [31:0] error;
    logic signed [31:0] tolerance;
    check(out_sts.freq == freq_mem[words], $sformatf(
          "word %0d: frequency %h, expected %h", words, out_sts.freq, freq_mem[words]));
    if (next_check < n_check && check_mem[next_check][95:64] == words) begin
      error     = out_sts.freq - check_mem[next_check][63:32];
      tolerance = check_mem[next_check][31:0];
      check(
          (error <= tolerance) && (-error <= tolerance), $sformatf(
          "word %0d: %0d MHz off the channel, tolerance %0d MHz", words, mhz(error), mhz(tolerance)
          ));
      $display("word %0d: %0d MHz off the channel offset, tolerance %0d MHz", words, mhz(error),
               mhz(tolerance));
      next_check++;
    end
    words++;
  endfunction

  function automatic void check_estimate();
    if (estimates < n_est) begin
      check(
          out_sts.est[0] == est_mem[estimates][31:0] && out_sts.est[1] == est_mem[estimates][63:32],
          $sformatf(
          "estimate %0d: %h %h, expected %h %h",
          estimates,
          out_sts.est[0],
          out_sts.est[1],
          est_mem[estimates][31:0],
          est_mem[estimates][63:32]
          ));
    end
    estimates++;
  endfunction

  task automatic check_cycle(int cycle);
    if (took_word) check_word();
    if (out_sts.est_valid) check_estimate();
  endtask

  task automatic check_totals();
    check(words == n_freq, $sformatf("%0d words, expected %0d", words, n_freq));
    check(estimates == n_est, $sformatf("%0d estimates, expected %0d", estimates, n_est));
    check(next_check == n_check, $sformatf("%0d channel checks, expected %0d", next_check, n_check
          ));
    $display("%s: %0d words, %0d estimates", TB_NAME, words, estimates);
  endtask

  initial replay();

endmodule
