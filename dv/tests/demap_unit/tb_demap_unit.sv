// =============================================================================
// tb_demap_unit.sv : demapper unit test, schedule replay against the model
// =============================================================================

`define IB_SYM_DEMAP

module tb_demap_unit;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  localparam string TB_NAME = "tb_demap_unit";
  localparam int MAX_CYCLES = 1024;
  localparam bit FEED_WORDS = 1'b0;

  `include "ib_sym_harness.svh"

  task automatic read_script();
    read_schedule();
  endtask

  task automatic drive_unit(int cycle);
    drive_control(ctrl_mem[cycle][4:0]);
    cfg           = '0;
    cfg.diff      = ctrl_mem[cycle][5];
    cfg.pol_swap  = ctrl_mem[cycle][6];
    cfg.scale_ovr = ctrl_mem[cycle][7];
    cfg.scale     = table_mem[ctrl_mem[cycle][15:8]];
  endtask

  task automatic check_cycle(int cycle);
    if (cycle > 0) check_output(cycle);
  endtask

  task automatic check_totals();
    check_words();
  endtask

  initial replay();

endmodule
