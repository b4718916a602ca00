// =============================================================================
// tb_cfo_unit.sv : CFO unit test, schedule replay against the model
// =============================================================================

`define IB_SYM_CFO

module tb_cfo_unit;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  localparam string TB_NAME = "tb_cfo_unit";
  localparam int MAX_CYCLES = 1024;
  localparam bit FEED_WORDS = 1'b0;

  `include "ib_sym_harness.svh"

  // ---------------------------------------------------------------------------
  // Frequency by the preset rules, updated after every cycle
  // ---------------------------------------------------------------------------
  // The preset is taken in reset and by the first word after a restart
  // pulse, from the active settings. A new epoch only loads the settings.
  logic [31:0] freq_model;
  logic        epoch_model;
  logic        preset_model;
  logic [ 7:0] select_model;
  logic        restart_model = 1'b0;

  task automatic update_freq(int cycle);
    logic [15:0] c;
    logic        restart_word;
    c = ctrl_mem[cycle];
    if (!c[0]) begin
      epoch_model   = c[4];
      preset_model  = c[5];
      select_model  = c[15:8];
      freq_model    = c[5] ? table_mem[c[15:8]] : '0;
      restart_model = 1'b0;
      return;
    end
    restart_word = c[1] && restart_model;
    if (c[1] && c[2] != epoch_model) begin
      epoch_model  = c[2];
      preset_model = c[5];
      select_model = c[15:8];
    end
    if (restart_word) begin
      freq_model = preset_model ? table_mem[select_model] : '0;
    end
    restart_model = (restart_model && !c[1]) || c[6];
  endtask

  // ---------------------------------------------------------------------------
  // Replay
  // ---------------------------------------------------------------------------
  task automatic read_script();
    read_schedule();
  endtask

  task automatic drive_unit(int cycle);
    drive_control(ctrl_mem[cycle][4:0]);
    cfg         = '0;
    cfg.preset  = ctrl_mem[cycle][5];
    cfg.freq    = table_mem[ctrl_mem[cycle][15:8]];
    cfg.gain    = 4'(cycle);
    acq         = '0;
    acq.restart = ctrl_mem[cycle][6];
  endtask

  task automatic check_cycle(int cycle);
    if (cycle == 0) return;
    check_output(cycle);
    update_freq(cycle - 1);
    check(out_sts.freq == freq_model, $sformatf(
          "cycle %0d: frequency %h, expected %h", cycle, out_sts.freq, freq_model));
  endtask

  task automatic check_totals();
    check_words();
  endtask

  initial replay();

endmodule
