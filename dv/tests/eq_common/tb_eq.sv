// =============================================================================
// tb_eq.sv : equalizer unit test, schedule replay against the model
// =============================================================================

`define IB_SYM_EQ

module tb_eq;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  localparam string TB_NAME = "tb_eq";
  localparam int MAX_CYCLES = 1024;
  localparam bit FEED_WORDS = 1'b0;

  `include "ib_sym_harness.svh"

  // ---------------------------------------------------------------------------
  // Live taps by the load rules, updated after every cycle
  // ---------------------------------------------------------------------------
  eq_taps_t taps_model;
  logic     epoch_model;

  function automatic eq_taps_t window_taps(int select);
    eq_taps_t window;
    window = table_mem[select];
    for (int f = 0; f < 4; f++) begin
      for (int t = EQ_TAPS; t < EQ_TAPS_MAX; t++) begin
        window[f][t] = '0;
      end
    end
    return window;
  endfunction

  task automatic update_taps(int cycle);
    logic [15:0] c;
    c = ctrl_mem[cycle];
    if (!c[0]) begin
      epoch_model = c[4];
      if (c[5]) begin
        taps_model = window_taps(c[15:8]);
      end else begin
        taps_model                      = '0;
        taps_model[0][(EQ_TAPS-1)/2][0] = 16'h4000;
        taps_model[3][(EQ_TAPS-1)/2][0] = 16'h4000;
      end
    end else if (c[1] && c[2] != epoch_model) begin
      epoch_model = c[2];
      if (c[5]) taps_model = window_taps(c[15:8]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Replay
  // ---------------------------------------------------------------------------
  task automatic read_script();
    read_schedule();
  endtask

  task automatic drive_unit(int cycle);
    drive_control(ctrl_mem[cycle][4:0]);
    cfg           = '0;
    cfg.load_taps = ctrl_mem[cycle][5];
    cfg.mode      = 2'(cycle);
    taps          = table_mem[ctrl_mem[cycle][15:8]];
  endtask

  task automatic check_cycle(int cycle);
    if (cycle == 0) return;
    check_output(cycle);
    update_taps(cycle - 1);
    check(out_taps == taps_model, $sformatf("cycle %0d: live taps differ", cycle));
  endtask

  task automatic check_totals();
    check_words();
  endtask

  initial replay();

endmodule
