// =============================================================================
// ib_cover_acq.sv : acquisition sequencer states and transitions
// =============================================================================

module ib_cover_acq
  import ib_regs_pkg::*;
(
  input logic       i_clk,
  input logic       i_rst_n,
  input logic       i_dp_active,
  input logic       i_start,
  input acq_state_e i_state
);

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // ---------------------------------------------------------------------------
  // States
  // ---------------------------------------------------------------------------
  cp_acq_idle :
  cover property (i_dp_active && i_state == ACQ_IDLE);
  cp_acq_settle :
  cover property (i_state == ACQ_SETTLE);
  cp_acq_scan :
  cover property (i_state == ACQ_SCAN);
  cp_acq_gen :
  cover property (i_state == ACQ_GEN);
  cp_acq_bank :
  cover property (i_state == ACQ_BANK);
  cp_acq_track :
  cover property (i_state == ACQ_TRACK);
  cp_acq_locked :
  cover property (i_state == ACQ_LOCKED);

  // ---------------------------------------------------------------------------
  // Transitions of the state table
  // ---------------------------------------------------------------------------
  cp_acq_idle_settle :
  cover property (i_state == ACQ_IDLE ##1 i_state == ACQ_SETTLE);
  cp_acq_settle_scan :
  cover property (i_state == ACQ_SETTLE ##1 i_state == ACQ_SCAN);
  cp_acq_settle_gen :
  cover property (i_state == ACQ_SETTLE ##1 i_state == ACQ_GEN);
  cp_acq_settle_track :
  cover property (i_state == ACQ_SETTLE ##1 i_state == ACQ_TRACK);
  cp_acq_scan_bank :
  cover property (i_state == ACQ_SCAN ##1 i_state == ACQ_BANK);
  cp_acq_scan_track :
  cover property (i_state == ACQ_SCAN ##1 i_state == ACQ_TRACK);
  cp_acq_gen_bank :
  cover property (i_state == ACQ_GEN ##1 i_state == ACQ_BANK);
  cp_acq_gen_track :
  cover property (i_state == ACQ_GEN ##1 i_state == ACQ_TRACK);
  cp_acq_bank_track :
  cover property (i_state == ACQ_BANK ##1 i_state == ACQ_TRACK);
  cp_acq_track_locked :
  cover property (i_state == ACQ_TRACK ##1 i_state == ACQ_LOCKED);
  cp_acq_locked_track :
  cover property (i_state == ACQ_LOCKED ##1 i_state == ACQ_TRACK);

  // Starts: a restart in SETTLE, TRACK and LOCKED, and RUN cleared while the
  // datapath runs
  cp_acq_restart_settle :
  cover property (i_state == ACQ_SETTLE && i_start);
  cp_acq_track_settle :
  cover property (i_state == ACQ_TRACK ##1 i_state == ACQ_SETTLE);
  cp_acq_locked_settle :
  cover property (i_state == ACQ_LOCKED ##1 i_state == ACQ_SETTLE);
  cp_acq_run_cleared :
  cover property (i_dp_active && i_state != ACQ_IDLE ##1 i_dp_active && i_state == ACQ_IDLE);

endmodule
