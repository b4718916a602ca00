# =============================================================================
# test.mk : phase-search frequency term, step and ramp, N = 64
# =============================================================================

cfo_fine_FILES   := dv/tb/ib_watchdog.sv dv/tests/cfo_fine/tb_cfo_fine.sv
cfo_fine_DEFINES := IB_N=64
cfo_fine_GEN      = $(PYTHON) dv/tests/cfo_fine/gen.py --n 64
cfo_fine_SEEDS   := 1
cfo_fine_SIMS    := sim
cfo_fine_DUT     := ib_cfo
cfo_fine_TIMEOUT := 900
# The phase search takes minutes to build in Verilator, so the closed loop
# runs in the simulator only
