# =============================================================================
# test.mk : equalizer at EQ_TAPS = 21 against the convolution model
# =============================================================================

eq_t21_FILES   := dv/tb/ib_watchdog.sv dv/tests/eq_common/tb_eq.sv
eq_t21_TOP     := tb_eq
eq_t21_DEFINES := IB_N=64 IB_EQ_TAPS=21
eq_t21_GEN      = $(PYTHON) dv/tests/eq_common/gen.py --taps 21
# Every coverage point that it hits in Verilator is hit by other runs
# (dv/coverage/redundant.py), so it runs in the simulator only
eq_t21_SIMS    := sim
eq_t21_DUT     := ib_eq
