# =============================================================================
# test.mk : CMA to RDE switch by count, by error and never
# =============================================================================

top_adapt_switch_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                          dv/tests/top_adapt_common/tb_top_adapt.sv
top_adapt_switch_TOP     := tb_top_adapt
top_adapt_switch_DEFINES := IB_N=64
top_adapt_switch_GEN      = $(PYTHON) dv/tests/top_adapt_common/gen.py switch
top_adapt_switch_SIMS    := sim
top_adapt_switch_DUT     := ib_rxeq_top
top_adapt_switch_TIMEOUT := 900
# The whole chain runs in the simulator only, to keep continuous integration
# inside its time. The top-level tests that coverage needs also run in
# Verilator.
