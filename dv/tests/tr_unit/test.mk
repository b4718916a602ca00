# =============================================================================
# test.mk : timing recovery unit, one scenario per seed, at N = 64
# =============================================================================
# Seeds 1 to 4 replay the interpolation, rate, overflow and gap scenarios,
# so that the unit is built once per simulator

tr_unit_FILES   := dv/tb/ib_watchdog.sv dv/tests/tr_common/tb_tr.sv
tr_unit_TOP     := tb_tr
tr_unit_DEFINES := IB_N=64
tr_unit_GEN      = $(PYTHON) dv/tests/tr_common/gen.py 64
tr_unit_SEEDS   := 1 2 3 4
tr_unit_SIMS    := verilator sim

# Every seed runs in the simulator. Verilator runs only the seeds whose
# coverage no other run gives (dv/coverage/redundant.py).
tr_unit_VERILATOR_SEEDS := 1 3
tr_unit_DUT     := ib_tr
