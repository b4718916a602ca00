# =============================================================================
# test.mk : impulses at both block edges at the dispersion limit
# =============================================================================

cdc_impulse_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/cdc_impulse/tb_cdc_impulse.sv
cdc_impulse_DEFINES := IB_N=64
cdc_impulse_GEN      = $(PYTHON) dv/tests/cdc_impulse/gen.py
cdc_impulse_SIMS    := verilator sim
cdc_impulse_DUT     := ib_cdc
