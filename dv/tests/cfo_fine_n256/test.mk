# =============================================================================
# test.mk : phase-search frequency term, step and ramp, N = 256
# =============================================================================

cfo_fine_n256_FILES   := dv/tb/ib_watchdog.sv dv/tests/cfo_fine/tb_cfo_fine.sv
cfo_fine_n256_TOP     := tb_cfo_fine
cfo_fine_n256_DEFINES := IB_N=256
cfo_fine_n256_GEN      = $(PYTHON) dv/tests/cfo_fine/gen.py --n 256
cfo_fine_n256_SEEDS   := 1
cfo_fine_n256_SIMS    := sim
cfo_fine_n256_DUT     := ib_cfo
cfo_fine_n256_TIMEOUT := 3600
