# =============================================================================
# test.mk : singular starts at four delays, detected and recovered
# =============================================================================

top_adapt_singular_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                          dv/tests/top_adapt_common/tb_top_adapt.sv
top_adapt_singular_TOP     := tb_top_adapt
top_adapt_singular_DEFINES := IB_N=64
top_adapt_singular_GEN      = $(PYTHON) dv/tests/top_adapt_common/gen.py singular
top_adapt_singular_SIMS    := sim verilator
top_adapt_singular_DUT     := ib_rxeq_top
top_adapt_singular_TIMEOUT := 900

# One Verilator model of this testbench serves the top-level tests at N = 64
# that coverage needs, and one seed is run in it
top_adapt_singular_VERILATOR_BUILD := top_adapt_n64
top_adapt_singular_VERILATOR_FLAGS := $(TOP_VERILATOR_FLAGS)
top_adapt_singular_VERILATOR_SEEDS := 1
