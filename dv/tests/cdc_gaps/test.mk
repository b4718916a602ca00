# =============================================================================
# test.mk : every gap pattern, each sample at exactly one output position
# =============================================================================

cdc_gaps_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/cdc_gaps/tb_cdc_gaps.sv
cdc_gaps_DEFINES := IB_N=64
cdc_gaps_GEN      = $(PYTHON) dv/tests/cdc_gaps/gen.py
# Every coverage point that it hits in Verilator is hit by other runs
# (dv/coverage/redundant.py), so it runs in the simulator only
cdc_gaps_SIMS    := sim
cdc_gaps_DUT     := ib_cdc
