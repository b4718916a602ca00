# =============================================================================
# test.mk : singular starts at four delays, detected and recovered
# =============================================================================

top_adapt_singular_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                          dv/tests/top_adapt_common/tb_top_adapt.sv
top_adapt_singular_TOP     := tb_top_adapt
top_adapt_singular_DEFINES := IB_N=64
top_adapt_singular_GEN      = $(PYTHON) dv/tests/top_adapt_common/gen.py singular
top_adapt_singular_SIMS    := sim
top_adapt_singular_DUT     := ib_rxeq_top
top_adapt_singular_TIMEOUT := 900

# The singularity cover point is reached in Verilator by top_lock_loss, so
# this test runs in the simulator only, to keep continuous integration inside
# its CPU time
