# =============================================================================
# test.mk : dispersion scan at N = 448 against the reference model
# =============================================================================

cdest_scan_n448_FILES   := dv/tb/ib_watchdog.sv dv/tests/cdest_common/tb_cdest_scan.sv
cdest_scan_n448_TOP     := tb_cdest_scan
cdest_scan_n448_DEFINES := IB_N=448
cdest_scan_n448_GEN      = $(PYTHON) dv/tests/cdest_common/gen_scan.py 448 11
cdest_scan_n448_SEEDS   := 1
cdest_scan_n448_SIMS    := sim
cdest_scan_n448_DUT     := ib_cdest
