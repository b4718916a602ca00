# =============================================================================
# test.mk : bank swap on the last valid word before a gap
# =============================================================================

cdc_swap_gap_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/cdc_swap_gap/tb_cdc_swap_gap.sv
cdc_swap_gap_DEFINES := IB_N=64
cdc_swap_gap_GEN      = $(PYTHON) dv/tests/cdc_swap_gap/gen.py
cdc_swap_gap_SIMS    := sim
cdc_swap_gap_DUT     := ib_cdc
