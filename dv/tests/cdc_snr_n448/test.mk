# =============================================================================
# test.mk : CDC output SNR against double precision, 448 points
# =============================================================================

cdc_snr_n448_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/cdc_snr_n448/tb_cdc_snr_n448.sv
cdc_snr_n448_DEFINES := IB_N=448
cdc_snr_n448_GEN      = $(PYTHON) dv/tests/cdc_snr_n448/gen.py
cdc_snr_n448_SIMS    := sim
cdc_snr_n448_DUT     := ib_cdc
