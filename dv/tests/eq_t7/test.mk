# =============================================================================
# test.mk : equalizer at EQ_TAPS = 7 against the convolution model
# =============================================================================

eq_t7_FILES   := dv/tb/ib_watchdog.sv dv/tests/eq_common/tb_eq.sv
eq_t7_TOP     := tb_eq
eq_t7_DEFINES := IB_N=64 IB_EQ_TAPS=7
eq_t7_GEN      = $(PYTHON) dv/tests/eq_common/gen.py --taps 7
eq_t7_SIMS    := verilator sim
eq_t7_DUT     := ib_eq
