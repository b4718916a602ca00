# =============================================================================
# test.mk : dispersion scan on the overlap-save spectrum at N = 448
# =============================================================================

cdc_scan_n448_FILES   := dv/tb/ib_watchdog.sv dv/tests/cdc_scan_common/tb_cdc_scan.sv
cdc_scan_n448_TOP     := tb_cdc_scan
cdc_scan_n448_DEFINES := IB_N=448
cdc_scan_n448_GEN      = $(PYTHON) dv/tests/cdc_scan_common/gen.py 448
cdc_scan_n448_SEEDS   := 1
cdc_scan_n448_SIMS    := sim
cdc_scan_n448_DUT     := ib_cdest
