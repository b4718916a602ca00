# =============================================================================
# test.mk : tap snapshot after a start from the polarization estimate
# =============================================================================

top_adapt_exact_est_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                          dv/tests/top_adapt_common/tb_top_adapt.sv
top_adapt_exact_est_TOP     := tb_top_adapt
top_adapt_exact_est_DEFINES := IB_N=64
top_adapt_exact_est_GEN      = $(PYTHON) dv/tests/top_adapt_common/gen.py exact_est
top_adapt_exact_est_SIMS    := sim
top_adapt_exact_est_DUT     := ib_rxeq_top
top_adapt_exact_est_TIMEOUT := 900
# The whole chain runs in the simulator only, to keep continuous integration
# inside its time. The top-level tests that coverage needs also run in
# Verilator.
