# =============================================================================
# test.mk : step gear below the equalizer's input scale
# =============================================================================

eq_acq_gear_FILES   := dv/tb/ib_watchdog.sv dv/tests/eq_adapt_common/tb_eq_adapt.sv
eq_acq_gear_TOP     := tb_eq_adapt
eq_acq_gear_DEFINES := IB_N=64 IB_EQ_TAPS=15
eq_acq_gear_GEN      = $(PYTHON) dv/tests/eq_acq_gear/gen.py gear --seed 1
eq_acq_gear_SIMS    := sim
eq_acq_gear_SEEDS   := 1
eq_acq_gear_DUT     := ib_eq
eq_acq_gear_TIMEOUT := 900
