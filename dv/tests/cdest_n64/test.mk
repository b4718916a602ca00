# =============================================================================
# test.mk : coefficient generator at N = 64 against the reference model
# =============================================================================

cdest_n64_FILES   := dv/tb/ib_watchdog.sv dv/tests/cdest_common/tb_cdest.sv
cdest_n64_TOP     := tb_cdest
cdest_n64_DEFINES := IB_N=64
cdest_n64_GEN      = $(PYTHON) dv/tests/cdest_common/gen.py 64 6
cdest_n64_SEEDS   := 1
cdest_n64_SIMS    := verilator sim
cdest_n64_DUT     := ib_cdest
