# =============================================================================
# test.mk : dispersion scan at N = 256 against the reference model
# =============================================================================

cdest_scan_n256_FILES   := dv/tb/ib_watchdog.sv dv/tests/cdest_common/tb_cdest_scan.sv
cdest_scan_n256_TOP     := tb_cdest_scan
cdest_scan_n256_DEFINES := IB_N=256
cdest_scan_n256_GEN      = $(PYTHON) dv/tests/cdest_common/gen_scan.py 256 11
cdest_scan_n256_SEEDS   := 1
cdest_scan_n256_SIMS    := verilator sim
cdest_scan_n256_DUT     := ib_cdest
