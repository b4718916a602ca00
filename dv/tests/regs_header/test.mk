# =============================================================================
# test.mk : software register header against package and decode
# =============================================================================

regs_header_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_apb_bfm.sv dv/tests/regs_header/tb_regs_header.sv
regs_header_DEFINES := IB_N=64
regs_header_GEN      = $(PYTHON) dv/tests/regs_header/gen.py --n 64 --taps 15 --wd 11 --wt 9 --wf 6 --we 10
regs_header_SEEDS   := 1
# Every coverage point that it hits in Verilator is hit by other runs
# (dv/coverage/redundant.py), so it runs in the simulator only
regs_header_SIMS    := sim
regs_header_DUT     := ib_regs
regs_header_INCDIRS := dv/tests/regs_common
