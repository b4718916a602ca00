# =============================================================================
# test.mk : FREEZE and a held run keep every tap
# =============================================================================

eq_adapt_freeze_FILES   := dv/tb/ib_watchdog.sv dv/tests/eq_adapt_common/tb_eq_adapt.sv
eq_adapt_freeze_TOP     := tb_eq_adapt
eq_adapt_freeze_DEFINES := IB_N=64 IB_EQ_TAPS=15
eq_adapt_freeze_GEN      = $(PYTHON) dv/tests/eq_adapt_common/gen.py freeze --seed 1
eq_adapt_freeze_SIMS    := sim
eq_adapt_freeze_SEEDS   := 1
eq_adapt_freeze_DUT     := ib_eq
eq_adapt_freeze_TIMEOUT := 900
