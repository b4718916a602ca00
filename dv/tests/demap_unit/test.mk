# =============================================================================
# test.mk : demapper decisions, LLR scale, differential decoding and swap
# =============================================================================

demap_unit_FILES   := dv/tb/ib_watchdog.sv dv/tests/demap_unit/tb_demap_unit.sv
demap_unit_DEFINES := IB_N=64
demap_unit_GEN      = $(PYTHON) dv/tests/demap_unit/gen.py
demap_unit_SEEDS   := 1 2
# Every coverage point that it hits in Verilator is hit by other runs
# (dv/coverage/redundant.py), so it runs in the simulator only
demap_unit_SIMS    := sim
demap_unit_DUT     := ib_demap
