# =============================================================================
# test.mk : enable in the transfer after a commit made in reset, N = 448
# =============================================================================

top_commit_enable_n448_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                                  dv/tests/top_common/tb_top.sv
top_commit_enable_n448_TOP     := tb_top
top_commit_enable_n448_DEFINES := IB_N=448
top_commit_enable_n448_GEN      = $(PYTHON) dv/tests/top_common/gen.py commitenable --n 448
top_commit_enable_n448_SIMS    := sim
top_commit_enable_n448_SEEDS   := 1
top_commit_enable_n448_DUT     := ib_rxeq_top
