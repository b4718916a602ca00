# =============================================================================
# test.mk : each reset in mid-traffic
# =============================================================================

top_reset_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                      dv/tests/top_common/tb_top.sv
top_reset_TOP     := tb_top
top_reset_DEFINES := IB_N=64
top_reset_GEN      = $(PYTHON) dv/tests/top_common/gen.py reset
top_reset_SIMS    := sim
top_reset_SEEDS   := 1 2
top_reset_DUT     := ib_rxeq_top
# The whole chain runs in the simulator only, because its Verilator build
# takes well over the time limit of a test
