# =============================================================================
# test.mk : build package helpers against exact Python values
# =============================================================================

pkg_smoke_FILES   := dv/tb/ib_watchdog.sv dv/tests/pkg_smoke/tb_pkg_smoke.sv
pkg_smoke_DEFINES := IB_N=64
pkg_smoke_GEN      = $(PYTHON) dv/tests/pkg_smoke/gen.py
pkg_smoke_SEEDS   := 1
# Every coverage point that it hits in Verilator is hit by other runs
# (dv/coverage/redundant.py), so it runs in the simulator only
pkg_smoke_SIMS    := sim
