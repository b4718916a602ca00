# =============================================================================
# test.mk : phase-search frequency term, step and ramp, N = 448
# =============================================================================

cfo_fine_n448_FILES   := dv/tb/ib_watchdog.sv dv/tests/cfo_fine/tb_cfo_fine.sv
cfo_fine_n448_TOP     := tb_cfo_fine
cfo_fine_n448_DEFINES := IB_N=448
cfo_fine_n448_GEN      = $(PYTHON) dv/tests/cfo_fine/gen.py --n 448
cfo_fine_n448_SEEDS   := 1
cfo_fine_n448_SIMS    := sim
cfo_fine_n448_DUT     := ib_cfo
cfo_fine_n448_TIMEOUT := 3600
