# =============================================================================
# test.mk : CDC output SNR against double precision, 256 points
# =============================================================================

cdc_snr_n256_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/cdc_snr_n256/tb_cdc_snr_n256.sv
cdc_snr_n256_DEFINES := IB_N=256
cdc_snr_n256_GEN      = $(PYTHON) dv/tests/cdc_snr_n256/gen.py
cdc_snr_n256_SIMS    := sim
cdc_snr_n256_DUT     := ib_cdc
