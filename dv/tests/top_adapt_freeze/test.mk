# =============================================================================
# test.mk : freeze by commit in mid-stream holds every tap
# =============================================================================

top_adapt_freeze_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                          dv/tests/top_adapt_common/tb_top_adapt.sv
top_adapt_freeze_TOP     := tb_top_adapt
top_adapt_freeze_DEFINES := IB_N=64
top_adapt_freeze_GEN      = $(PYTHON) dv/tests/top_adapt_common/gen.py freeze
top_adapt_freeze_SIMS    := sim
top_adapt_freeze_DUT     := ib_rxeq_top
top_adapt_freeze_TIMEOUT := 900
# The whole chain runs in the simulator only, to keep continuous integration
# inside its time. The top-level tests that coverage needs also run in
# Verilator.
