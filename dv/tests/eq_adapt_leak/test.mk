# =============================================================================
# test.mk : leakage bounds the taps on band-limited noise
# =============================================================================

eq_adapt_leak_FILES   := dv/tb/ib_watchdog.sv dv/tests/eq_adapt_common/tb_eq_adapt.sv
eq_adapt_leak_TOP     := tb_eq_adapt
eq_adapt_leak_DEFINES := IB_N=64 IB_EQ_TAPS=15
eq_adapt_leak_GEN      = $(PYTHON) dv/tests/eq_adapt_common/gen.py leak --seed 1
eq_adapt_leak_SIMS    := sim
eq_adapt_leak_SEEDS   := 1
eq_adapt_leak_DUT     := ib_eq
eq_adapt_leak_TIMEOUT := 900
