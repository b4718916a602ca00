# =============================================================================
# test.mk : register access types, strobes and random traffic
# =============================================================================

regs_access_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_regs_model_pkg.sv \
                       dv/tests/regs_access/tb_regs_access.sv
regs_access_DEFINES := IB_N=64
regs_access_SEEDS   := 1 2 3
regs_access_SIMS    := verilator sim

# Every seed runs in the simulator. Verilator runs only the seeds whose
# coverage no other run gives (dv/coverage/redundant.py).
regs_access_VERILATOR_SEEDS := 1
regs_access_DUT     := ib_regs
regs_access_INCDIRS := dv/tests/regs_common
