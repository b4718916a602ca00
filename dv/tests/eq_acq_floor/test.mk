# =============================================================================
# test.mk : error switch held by the signal power floor
# =============================================================================

eq_acq_floor_FILES   := dv/tb/ib_watchdog.sv dv/tests/eq_adapt_common/tb_eq_adapt.sv
eq_acq_floor_TOP     := tb_eq_adapt
eq_acq_floor_DEFINES := IB_N=64 IB_EQ_TAPS=15
eq_acq_floor_GEN      = $(PYTHON) dv/tests/eq_acq_gear/gen.py floor --seed 1
eq_acq_floor_SIMS    := sim
eq_acq_floor_SEEDS   := 1
eq_acq_floor_DUT     := ib_eq
eq_acq_floor_TIMEOUT := 900
