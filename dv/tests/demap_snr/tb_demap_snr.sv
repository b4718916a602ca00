// =============================================================================
// tb_demap_snr.sv : SNR estimate and LLR scale against the model and channel
// =============================================================================

`define IB_SYM_DEMAP

module tb_demap_snr;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  localparam string TB_NAME = "tb_demap_snr";
  localparam int MAX_CYCLES = 8192;
  localparam bit FEED_WORDS = 1'b1;
  localparam int MAX_WIN = 512;
  localparam int MAX_STEP = 8;

  `include "ib_sym_harness.svh"

  // ---------------------------------------------------------------------------
  // Script
  // ---------------------------------------------------------------------------
  // Control bits: reset, valid, epoch, scale override, the restarts of the
  // SNR average, a stale window and the scale in bits 16 to 31. Expected words hold the LLRs and the clip count above them.
  logic [31:0] control_mem[MAX_CYCLES];
  logic [31:0] scale_mem  [MAX_CYCLES];
  logic [31:0] snr_mem    [   MAX_WIN];
  logic [31:0] avg_mem    [   MAX_WIN];
  logic [63:0] step_mem   [  MAX_STEP];
  int          n_words;
  int          n_windows;
  int          n_averages;
  int          n_steps;
  int          tolerance;

  task automatic read_script();
    read_sizes("sizes.txt", {MAX_CYCLES, 0, 0, MAX_WIN, MAX_STEP, 0, MAX_WIN});
    n_words    = sizes[1];
    n_expect   = sizes[2];
    n_windows  = sizes[3];
    n_steps    = sizes[4];
    tolerance  = sizes[5];
    n_averages = sizes[6];
    $readmemh(path("ctrl.hex"), control_mem);
    $readmemh(path("data.hex"), data_mem);
    $readmemh(path("expect.hex"), expect_mem);
    $readmemh(path("scale.hex"), scale_mem);
    $readmemh(path("snr.hex"), snr_mem);
    $readmemh(path("avg.hex"), avg_mem);
    $readmemh(path("steps.hex"), step_mem);
  endtask

  task automatic drive_unit(int cycle);
    logic [31:0] c = control_mem[cycle];
    drive_control({c[2], 1'b0, c[2:0]});
    cfg           = '0;
    cfg.scale_ovr = c[3];
    cfg.scale     = c[31:16];
    snr_ctl       = '{restart: c[5:4], stale: c[6]};
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int inputs = 0;
  int windows = 0;
  int averages = 0;
  int db_sum       [MAX_WIN];
  int avg_db       [MAX_WIN] [NPOL];

  function automatic void check_llrs();
    logic [W_EXPECT-1:0] expected;
    expected = expect_mem[seen];
    check(out_data == W_OUT'(expected), $sformatf("word %0d: LLRs differ", seen));
    check(out_sat == expected[W_OUT+:16], $sformatf(
          "word %0d: clip count %0d, expected %0d", seen, out_sat, expected[W_OUT+:16]));
    seen++;
  endfunction

  // The scales of the word taken in the previous clock
  function automatic void check_scale();
    check(out_snr.scale == scale_mem[inputs], $sformatf(
          "word %0d: scales %h, expected %h", inputs, out_snr.scale, scale_mem[inputs]));
    inputs++;
  endfunction

  function automatic void check_window();
    if (windows < n_windows) begin
      check(
          out_snr.snr_db[0] == snr_mem[windows][15:0] && out_snr.snr_db[1] == snr_mem[windows][31:16],
          $sformatf(
          "window %0d: %h %h, expected %h %h",
          windows,
          out_snr.snr_db[0],
          out_snr.snr_db[1],
          snr_mem[windows][15:0],
          snr_mem[windows][31:16]
          ));
      db_sum[windows] = int'($signed(out_snr.snr_db[0])) + int'($signed(out_snr.snr_db[1]));
    end
    windows++;
  endfunction

  function automatic void check_average();
    if (averages < n_averages) begin
      check(
          out_snr.avg_db[0] == avg_mem[averages][15:0] && out_snr.avg_db[1] == avg_mem[averages][31:16],
          $sformatf(
          "sliding estimate %0d: %h %h, expected %h %h",
          averages,
          out_snr.avg_db[0],
          out_snr.avg_db[1],
          avg_mem[averages][15:0],
          avg_mem[averages][31:16]
          ));
      for (int p = 0; p < NPOL; p++) avg_db[averages][p] = int'($signed(out_snr.avg_db[p]));
    end
    averages++;
  endfunction

  // Mean of both polarizations over the windows of each SNR step
  function automatic void check_steps();
    for (int i = 0; i < n_steps; i++) begin
      int start;
      int count;
      int mean;
      int channel;
      start   = int'(step_mem[i][63:32]);
      count   = int'(step_mem[i][31:16]);
      channel = int'(step_mem[i][15:0]);
      mean    = 0;
      for (int w = start; w < start + count; w++) mean += db_sum[w];
      mean = mean / (2 * count);
      check((mean - channel <= tolerance) && (channel - mean <= tolerance), $sformatf(
            "step %0d: mean estimate %0d/256 dB, channel %0d/256 dB", i, mean, channel));
      $display("channel %0d/256 dB: mean estimate %0d/256 dB over %0d windows", channel, mean,
               count);

      // The last sliding estimate of the step covers only words of the step
      for (int p = 0; p < NPOL; p++) begin
        int last;
        last = avg_db[start+count-1][p];
        check((last - channel <= tolerance) && (channel - last <= tolerance), $sformatf(
              "step %0d pol %0d: last sliding estimate %0d/256 dB, channel %0d/256 dB",
              i,
              p,
              last,
              channel
              ));
      end
    end
  endfunction

  task automatic check_cycle(int cycle);
    if (took_word) check_scale();
    if (rst_n && out_valid) check_llrs();
    if (rst_n && out_snr.valid) check_window();
    if (rst_n && out_snr.avg_valid) check_average();
  endtask

  task automatic check_totals();
    check_words();
    check(inputs == n_words, $sformatf("%0d input words, expected %0d", inputs, n_words));
    check(windows == n_windows, $sformatf("%0d windows, expected %0d", windows, n_windows));
    check(averages == n_averages, $sformatf(
          "%0d sliding estimates, expected %0d", averages, n_averages));
    check_steps();
    $display("%s: %0d input words, %0d windows, %0d sliding estimates", TB_NAME, inputs, windows,
             averages);
  endtask

  initial replay();

endmodule
