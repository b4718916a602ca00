# =============================================================================
# test.mk : adaptation rules at EQ_TAPS = 7
# =============================================================================

eq_adapt_t7_FILES   := dv/tb/ib_watchdog.sv dv/tests/eq_adapt_common/tb_eq_adapt.sv
eq_adapt_t7_TOP     := tb_eq_adapt
eq_adapt_t7_DEFINES := IB_N=64 IB_EQ_TAPS=7
eq_adapt_t7_GEN      = $(PYTHON) dv/tests/eq_adapt_common/gen.py exact --n 64 --taps 7 --seed 1
eq_adapt_t7_SIMS    := sim
eq_adapt_t7_DUT     := ib_eq
eq_adapt_t7_TIMEOUT := 900
