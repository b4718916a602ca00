# =============================================================================
# test.mk : front-end unit test at N = 256
# =============================================================================

fe_unit_n256_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/fe_unit/tb_fe_unit.sv
fe_unit_n256_TOP     := tb_fe_unit
fe_unit_n256_DEFINES := IB_N=256
fe_unit_n256_GEN      = $(PYTHON) dv/tests/fe_unit/gen.py --n 256
fe_unit_n256_SEEDS   := 1
fe_unit_n256_SIMS    := verilator sim
fe_unit_n256_DUT     := ib_fe
