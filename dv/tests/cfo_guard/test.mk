# =============================================================================
# test.mk : gain-1 load held until both polarizations agree
# =============================================================================

cfo_guard_FILES   := dv/tb/ib_watchdog.sv dv/tests/cfo_pullin/tb_cfo_pullin.sv
cfo_guard_TOP     := tb_cfo_pullin
cfo_guard_DEFINES := IB_N=64
cfo_guard_GEN      = $(PYTHON) dv/tests/cfo_guard/gen.py --n 64
cfo_guard_SEEDS   := 1
cfo_guard_SIMS    := verilator sim
cfo_guard_DUT     := ib_cfo
cfo_guard_TIMEOUT := 900
