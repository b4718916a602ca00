# =============================================================================
# test.mk : generated banks and the dispersion clamp
# =============================================================================

cdc_gen_bank_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/cdc_gen_bank/tb_cdc_gen_bank.sv
cdc_gen_bank_DEFINES := IB_N=64
cdc_gen_bank_GEN      = $(PYTHON) dv/tests/cdc_gen_bank/gen.py
# Every coverage point that it hits in Verilator is hit by other runs
# (dv/coverage/redundant.py), so it runs in the simulator only
cdc_gen_bank_SIMS    := sim
cdc_gen_bank_DUT     := ib_cdc
