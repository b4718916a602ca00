# =============================================================================
# test.mk : coefficient generator at N = 448 against the reference model
# =============================================================================

cdest_n448_FILES   := dv/tb/ib_watchdog.sv dv/tests/cdest_common/tb_cdest.sv
cdest_n448_TOP     := tb_cdest
cdest_n448_DEFINES := IB_N=448
cdest_n448_GEN      = $(PYTHON) dv/tests/cdest_common/gen.py 448 6
cdest_n448_SEEDS   := 1
cdest_n448_SIMS    := sim
cdest_n448_DUT     := ib_cdest
