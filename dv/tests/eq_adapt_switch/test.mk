# =============================================================================
# test.mk : CMA to RDE switch by count and by error
# =============================================================================

eq_adapt_switch_FILES   := dv/tb/ib_watchdog.sv dv/tests/eq_adapt_common/tb_eq_adapt.sv
eq_adapt_switch_TOP     := tb_eq_adapt
eq_adapt_switch_DEFINES := IB_N=64 IB_EQ_TAPS=15
eq_adapt_switch_GEN      = $(PYTHON) dv/tests/eq_adapt_common/gen.py switch --seed 1
eq_adapt_switch_SIMS    := sim
eq_adapt_switch_SEEDS   := 1
eq_adapt_switch_DUT     := ib_eq
eq_adapt_switch_TIMEOUT := 900
