# =============================================================================
# test.mk : CFO at the range edges with a 45-degree launch until separation
# =============================================================================

cfo_launch45_FILES   := dv/tb/ib_watchdog.sv dv/tests/cfo_pullin/tb_cfo_pullin.sv
cfo_launch45_TOP     := tb_cfo_pullin
cfo_launch45_DEFINES := IB_N=64
cfo_launch45_GEN      = $(PYTHON) dv/tests/cfo_pullin/gen.py --n 64 --case launch45
cfo_launch45_SEEDS   := 1
cfo_launch45_SIMS    := verilator sim
cfo_launch45_DUT     := ib_cfo
cfo_launch45_TIMEOUT := 900
