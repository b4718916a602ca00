# =============================================================================
# test.mk : lock detection, reacquisition, sequencer and resets
# =============================================================================

regs_lock_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_apb_bfm.sv dv/tests/regs_lock/tb_regs_lock.sv
regs_lock_DEFINES := IB_N=64
regs_lock_SEEDS   := 1 2 3
regs_lock_SIMS    := verilator sim

# Every seed runs in the simulator. Verilator runs only the seeds whose
# coverage no other run gives (dv/coverage/redundant.py).
regs_lock_VERILATOR_SEEDS := 1
regs_lock_DUT     := ib_regs
regs_lock_INCDIRS := dv/tests/regs_common
