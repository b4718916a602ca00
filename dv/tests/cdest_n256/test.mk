# =============================================================================
# test.mk : coefficient generator at N = 256 against the reference model
# =============================================================================

cdest_n256_FILES   := dv/tb/ib_watchdog.sv dv/tests/cdest_common/tb_cdest.sv
cdest_n256_TOP     := tb_cdest
cdest_n256_DEFINES := IB_N=256
cdest_n256_GEN      = $(PYTHON) dv/tests/cdest_common/gen.py 256 6
cdest_n256_SEEDS   := 1
# Every coverage point that it hits in Verilator is hit by other runs
# (dv/coverage/redundant.py), so it runs in the simulator only
cdest_n256_SIMS    := sim
cdest_n256_DUT     := ib_cdest
