# =============================================================================
# test.mk : adaptation rules at N = 256
# =============================================================================

eq_adapt_n256_FILES   := dv/tb/ib_watchdog.sv dv/tests/eq_adapt_common/tb_eq_adapt.sv
eq_adapt_n256_TOP     := tb_eq_adapt
eq_adapt_n256_DEFINES := IB_N=256 IB_EQ_TAPS=15
eq_adapt_n256_GEN      = $(PYTHON) dv/tests/eq_adapt_common/gen.py exact --n 256 --taps 15 --seed 3
eq_adapt_n256_SIMS    := sim
eq_adapt_n256_DUT     := ib_eq
eq_adapt_n256_TIMEOUT := 900
