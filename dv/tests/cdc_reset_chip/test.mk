# =============================================================================
# test.mk : chip reset in mid-traffic, banks cleared
# =============================================================================

cdc_reset_chip_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/cdc_reset_chip/tb_cdc_reset_chip.sv
cdc_reset_chip_DEFINES := IB_N=64
cdc_reset_chip_GEN      = $(PYTHON) dv/tests/cdc_reset_chip/gen.py
cdc_reset_chip_SIMS    := verilator
cdc_reset_chip_DUT     := ib_cdc
