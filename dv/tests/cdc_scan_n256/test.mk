# =============================================================================
# test.mk : dispersion scan on the overlap-save spectrum at N = 256
# =============================================================================

cdc_scan_n256_FILES   := dv/tb/ib_watchdog.sv dv/tests/cdc_scan_common/tb_cdc_scan.sv
cdc_scan_n256_TOP     := tb_cdc_scan
cdc_scan_n256_DEFINES := IB_N=256
cdc_scan_n256_GEN      = $(PYTHON) dv/tests/cdc_scan_common/gen.py 256
cdc_scan_n256_SEEDS   := 1
cdc_scan_n256_SIMS    := sim
cdc_scan_n256_DUT     := ib_cdest
