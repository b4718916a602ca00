# =============================================================================
# test.mk : phase-search term alone, clock-exact pending step
# =============================================================================

cfo_fine_unit_FILES   := dv/tb/ib_watchdog.sv dv/tests/cfo_fine_unit/tb_cfo_fine_unit.sv
cfo_fine_unit_DEFINES := IB_N=64
cfo_fine_unit_GEN      = $(PYTHON) dv/tests/cfo_fine_unit/gen.py --n 64 --seeds 1,2,3
cfo_fine_unit_SEEDS   := 1 2 3
cfo_fine_unit_SIMS    := verilator sim
cfo_fine_unit_DUT     := ib_cfo_fine
