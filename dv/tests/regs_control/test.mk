# =============================================================================
# test.mk : commit, resets, bank swap and windows of the register unit
# =============================================================================

regs_control_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_regs_model_pkg.sv \
                        dv/tests/regs_control/tb_regs_control.sv
regs_control_DEFINES := IB_N=64
regs_control_SEEDS   := 1 2
regs_control_SIMS    := verilator sim
regs_control_DUT     := ib_regs
regs_control_INCDIRS := dv/tests/regs_common
