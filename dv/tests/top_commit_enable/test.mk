# =============================================================================
# test.mk : enable in the transfer after a commit made in reset
# =============================================================================

top_commit_enable_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                             dv/tests/top_common/tb_top.sv
top_commit_enable_TOP     := tb_top
top_commit_enable_DEFINES := IB_N=64
top_commit_enable_GEN      = $(PYTHON) dv/tests/top_common/gen.py commitenable
top_commit_enable_SIMS    := sim
top_commit_enable_SEEDS   := 1
top_commit_enable_DUT     := ib_rxeq_top
