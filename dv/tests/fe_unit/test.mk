# =============================================================================
# test.mk : front-end unit test at N = 64
# =============================================================================

fe_unit_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/fe_unit/tb_fe_unit.sv
fe_unit_TOP     := tb_fe_unit
fe_unit_DEFINES := IB_N=64
fe_unit_GEN      = $(PYTHON) dv/tests/fe_unit/gen.py --n 64
fe_unit_SEEDS   := 1 2 3
# Every coverage point that it hits in Verilator is hit by other runs
# (dv/coverage/redundant.py), so it runs in the simulator only
fe_unit_SIMS    := sim
fe_unit_DUT     := ib_fe
