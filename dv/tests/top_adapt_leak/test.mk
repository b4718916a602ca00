# =============================================================================
# test.mk : tap energy under leakage on a noise-only input
# =============================================================================

top_adapt_leak_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                          dv/tests/top_adapt_common/tb_top_adapt.sv
top_adapt_leak_TOP     := tb_top_adapt
top_adapt_leak_DEFINES := IB_N=64
top_adapt_leak_GEN      = $(PYTHON) dv/tests/top_adapt_common/gen.py leak
top_adapt_leak_SIMS    := sim
top_adapt_leak_DUT     := ib_rxeq_top
top_adapt_leak_TIMEOUT := 900
# The whole chain runs in the simulator only, to keep continuous integration
# inside its time. The top-level tests that coverage needs also run in
# Verilator.
