# =============================================================================
# test.mk : lock detection at N = 448, adjacent settle blocks
# =============================================================================

regs_lock_n448_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_apb_bfm.sv dv/tests/regs_lock/tb_regs_lock.sv
regs_lock_n448_TOP     := tb_regs_lock
regs_lock_n448_DEFINES := IB_N=448
regs_lock_n448_SEEDS   := 1 2
regs_lock_n448_SIMS    := sim
regs_lock_n448_DUT     := ib_regs
regs_lock_n448_INCDIRS := dv/tests/regs_common
