# =============================================================================
# test.mk : adaptation rules at EQ_TAPS = 21
# =============================================================================

eq_adapt_t21_FILES   := dv/tb/ib_watchdog.sv dv/tests/eq_adapt_common/tb_eq_adapt.sv
eq_adapt_t21_TOP     := tb_eq_adapt
eq_adapt_t21_DEFINES := IB_N=64 IB_EQ_TAPS=21
eq_adapt_t21_GEN      = $(PYTHON) dv/tests/eq_adapt_common/gen.py exact --n 64 --taps 21 --seed 3
eq_adapt_t21_SIMS    := sim
eq_adapt_t21_DUT     := ib_eq
eq_adapt_t21_TIMEOUT := 900
