# =============================================================================
# test.mk : CFO pull-in and tracking at the default interval, N = 448
# =============================================================================

cfo_pullin_n448_FILES   := dv/tb/ib_watchdog.sv dv/tests/cfo_pullin/tb_cfo_pullin.sv
cfo_pullin_n448_TOP     := tb_cfo_pullin
cfo_pullin_n448_DEFINES := IB_N=448
cfo_pullin_n448_GEN      = $(PYTHON) dv/tests/cfo_pullin/gen.py --n 448 --case pullin
cfo_pullin_n448_SEEDS   := 1
cfo_pullin_n448_SIMS    := sim
cfo_pullin_n448_DUT     := ib_cfo
cfo_pullin_n448_TIMEOUT := 1800
