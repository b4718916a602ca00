# =============================================================================
# test.mk : dispersion scan at N = 64 against the reference model
# =============================================================================

cdest_scan_n64_FILES   := dv/tb/ib_watchdog.sv dv/tests/cdest_common/tb_cdest_scan.sv
cdest_scan_n64_TOP     := tb_cdest_scan
cdest_scan_n64_DEFINES := IB_N=64
cdest_scan_n64_GEN      = $(PYTHON) dv/tests/cdest_common/gen_scan.py 64 11
cdest_scan_n64_SEEDS   := 1
# Every coverage point that it hits in Verilator is hit by other runs
# (dv/coverage/redundant.py), so it runs in the simulator only
cdest_scan_n64_SIMS    := sim
cdest_scan_n64_DUT     := ib_cdest
