# =============================================================================
# test.mk : lock detection at N = 256, lag of two blocks
# =============================================================================

regs_lock_n256_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_apb_bfm.sv dv/tests/regs_lock/tb_regs_lock.sv
regs_lock_n256_TOP     := tb_regs_lock
regs_lock_n256_DEFINES := IB_N=256
regs_lock_n256_SEEDS   := 1 2
regs_lock_n256_SIMS    := sim
regs_lock_n256_DUT     := ib_regs
regs_lock_n256_INCDIRS := dv/tests/regs_common
