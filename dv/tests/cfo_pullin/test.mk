# =============================================================================
# test.mk : CFO pull-in at 0, +-1 and +-2 GHz, and tracking, N = 64
# =============================================================================

cfo_pullin_FILES   := dv/tb/ib_watchdog.sv dv/tests/cfo_pullin/tb_cfo_pullin.sv
cfo_pullin_DEFINES := IB_N=64
cfo_pullin_GEN      = $(PYTHON) dv/tests/cfo_pullin/gen.py --n 64 --case pullin
cfo_pullin_SEEDS   := 1
cfo_pullin_SIMS    := verilator sim
cfo_pullin_DUT     := ib_cfo
cfo_pullin_TIMEOUT := 900
