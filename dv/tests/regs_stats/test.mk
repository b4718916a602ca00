# =============================================================================
# test.mk : statistics counters, snapshot rule and interrupts
# =============================================================================

regs_stats_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_apb_bfm.sv dv/tests/regs_stats/tb_regs_stats.sv
regs_stats_DEFINES := IB_N=64
regs_stats_SEEDS   := 1 2
regs_stats_SIMS    := verilator sim
regs_stats_DUT     := ib_regs
regs_stats_INCDIRS := dv/tests/regs_common
