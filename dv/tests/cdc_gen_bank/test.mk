# =============================================================================
# test.mk : generated banks and the dispersion clamp
# =============================================================================

cdc_gen_bank_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/cdc_gen_bank/tb_cdc_gen_bank.sv
cdc_gen_bank_DEFINES := IB_N=64
cdc_gen_bank_GEN      = $(PYTHON) dv/tests/cdc_gen_bank/gen.py
cdc_gen_bank_SIMS    := verilator
cdc_gen_bank_DUT     := ib_cdc
