# =============================================================================
# test.mk : CFO derotation, NCO continuity and presets
# =============================================================================

cfo_unit_FILES   := dv/tb/ib_watchdog.sv dv/tests/cfo_unit/tb_cfo_unit.sv
cfo_unit_DEFINES := IB_N=64
cfo_unit_GEN      = $(PYTHON) dv/tests/cfo_unit/gen.py
cfo_unit_SEEDS   := 1 2
cfo_unit_SIMS    := verilator sim

# Every seed runs in the simulator. Verilator runs only the seeds whose
# coverage no other run gives (dv/coverage/redundant.py).
cfo_unit_VERILATOR_SEEDS := 1
cfo_unit_DUT     := ib_cfo
