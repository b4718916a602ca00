# =============================================================================
# test.mk : singular start found, rewritten and converged
# =============================================================================

eq_adapt_singular_FILES   := dv/tb/ib_watchdog.sv dv/tests/eq_adapt_common/tb_eq_adapt.sv
eq_adapt_singular_TOP     := tb_eq_adapt
eq_adapt_singular_DEFINES := IB_N=64 IB_EQ_TAPS=15
eq_adapt_singular_GEN      = $(PYTHON) dv/tests/eq_adapt_common/gen.py singular --seed 1
eq_adapt_singular_SIMS    := sim
eq_adapt_singular_SEEDS   := 1 2
eq_adapt_singular_DUT     := ib_eq
eq_adapt_singular_TIMEOUT := 900
