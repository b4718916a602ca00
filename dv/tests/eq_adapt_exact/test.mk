# =============================================================================
# test.mk : every adaptation rule against the clock-exact model
# =============================================================================

eq_adapt_exact_FILES   := dv/tb/ib_watchdog.sv dv/tests/eq_adapt_common/tb_eq_adapt.sv
eq_adapt_exact_TOP     := tb_eq_adapt
eq_adapt_exact_DEFINES := IB_N=64 IB_EQ_TAPS=15
eq_adapt_exact_GEN      = $(PYTHON) dv/tests/eq_adapt_common/gen.py exact --seed 3
eq_adapt_exact_SIMS    := verilator sim

# Every seed runs in the simulator. Verilator runs only the seeds whose
# coverage no other run gives (dv/coverage/redundant.py).
eq_adapt_exact_VERILATOR_SEEDS := 1
eq_adapt_exact_SEEDS   := 1 2
eq_adapt_exact_DUT     := ib_eq
eq_adapt_exact_TIMEOUT := 900
