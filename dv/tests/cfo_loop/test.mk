# =============================================================================
# test.mk : CFO loop rules, freeze, run, restarts and presets, N = 64
# =============================================================================

cfo_loop_FILES   := dv/tb/ib_watchdog.sv dv/tests/cfo_pullin/tb_cfo_pullin.sv
cfo_loop_TOP     := tb_cfo_pullin
cfo_loop_DEFINES := IB_N=64
cfo_loop_GEN      = $(PYTHON) dv/tests/cfo_pullin/gen.py --n 64 --case loop
cfo_loop_SEEDS   := 1 2
cfo_loop_SIMS    := verilator sim
cfo_loop_DUT     := ib_cfo
