# =============================================================================
# test.mk : convergence with 1.5 symbols of DGD
# =============================================================================

eq_adapt_dgd_FILES   := dv/tb/ib_watchdog.sv dv/tests/eq_adapt_common/tb_eq_adapt.sv
eq_adapt_dgd_TOP     := tb_eq_adapt
eq_adapt_dgd_DEFINES := IB_N=64 IB_EQ_TAPS=15
eq_adapt_dgd_GEN      = $(PYTHON) dv/tests/eq_adapt_common/gen.py dgd --seed 1
eq_adapt_dgd_SIMS    := sim
eq_adapt_dgd_SEEDS   := 1
eq_adapt_dgd_DUT     := ib_eq
eq_adapt_dgd_TIMEOUT := 900
