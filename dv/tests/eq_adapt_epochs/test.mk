# =============================================================================
# test.mk : frequent epochs against the clock-exact model
# =============================================================================

eq_adapt_epochs_FILES   := dv/tb/ib_watchdog.sv dv/tests/eq_adapt_common/tb_eq_adapt.sv
eq_adapt_epochs_TOP     := tb_eq_adapt
eq_adapt_epochs_DEFINES := IB_N=64 IB_EQ_TAPS=15
eq_adapt_epochs_GEN      = $(PYTHON) dv/tests/eq_adapt_common/gen.py epochs --seed 1
eq_adapt_epochs_SIMS    := sim
eq_adapt_epochs_DUT     := ib_eq
eq_adapt_epochs_TIMEOUT := 900
