# =============================================================================
# test.mk : dispersion scan on the overlap-save spectrum at N = 64
# =============================================================================

cdc_scan_n64_FILES   := dv/tb/ib_watchdog.sv dv/tests/cdc_scan_common/tb_cdc_scan.sv
cdc_scan_n64_TOP     := tb_cdc_scan
cdc_scan_n64_DEFINES := IB_N=64
cdc_scan_n64_GEN      = $(PYTHON) dv/tests/cdc_scan_common/gen.py 64
cdc_scan_n64_SEEDS   := 1
cdc_scan_n64_SIMS    := verilator sim
cdc_scan_n64_DUT     := ib_cdest
