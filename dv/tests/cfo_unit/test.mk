# =============================================================================
# test.mk : CFO derotation, NCO continuity and presets
# =============================================================================

cfo_unit_FILES   := dv/tb/ib_watchdog.sv dv/tests/cfo_unit/tb_cfo_unit.sv
cfo_unit_DEFINES := IB_N=64
cfo_unit_GEN      = $(PYTHON) dv/tests/cfo_unit/gen.py
cfo_unit_SEEDS   := 1 2
cfo_unit_SIMS    := verilator sim
cfo_unit_DUT     := ib_cfo
