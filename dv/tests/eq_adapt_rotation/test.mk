# =============================================================================
# test.mk : convergence over a grid of polarization rotations
# =============================================================================

eq_adapt_rotation_FILES   := dv/tb/ib_watchdog.sv dv/tests/eq_adapt_common/tb_eq_adapt.sv
eq_adapt_rotation_TOP     := tb_eq_adapt
eq_adapt_rotation_DEFINES := IB_N=64 IB_EQ_TAPS=15
eq_adapt_rotation_GEN      = $(PYTHON) dv/tests/eq_adapt_common/gen.py rotation --seed 1
eq_adapt_rotation_SIMS    := sim
eq_adapt_rotation_SEEDS   := 1
eq_adapt_rotation_DUT     := ib_eq
eq_adapt_rotation_TIMEOUT := 900
