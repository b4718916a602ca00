# =============================================================================
# test.mk : equalizer at EQ_TAPS = 15 against the convolution model
# =============================================================================

eq_t15_FILES   := dv/tb/ib_watchdog.sv dv/tests/eq_common/tb_eq.sv
eq_t15_TOP     := tb_eq
eq_t15_DEFINES := IB_N=64 IB_EQ_TAPS=15
eq_t15_GEN      = $(PYTHON) dv/tests/eq_common/gen.py --taps 15
# Every coverage point that it hits in Verilator is hit by other runs
# (dv/coverage/redundant.py), so it runs in the simulator only
eq_t15_SIMS    := sim
eq_t15_DUT     := ib_eq
