# =============================================================================
# test.mk : symbol rate at, above and below the limit
# =============================================================================

top_rate_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                      dv/tests/top_common/tb_top.sv
top_rate_TOP     := tb_top
top_rate_DEFINES := IB_N=64
top_rate_GEN      = $(PYTHON) dv/tests/top_common/gen.py rate
top_rate_SIMS    := sim
top_rate_DUT     := ib_rxeq_top
# The whole chain runs in the simulator only, because its Verilator build
# takes well over the time limit of a test
