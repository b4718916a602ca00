# =============================================================================
# test.mk : carrier phase recovery at N = 64 against the model
# =============================================================================

# Seed s runs case (s - 1) mod 5: static, track, seam, bypass, reset. One
# build serves all five, because the unit at N = 64 takes minutes to compile.
cpr_n64_FILES   := dv/tb/ib_watchdog.sv dv/tests/cpr_common/tb_cpr.sv
cpr_n64_TOP     := tb_cpr
cpr_n64_DEFINES := IB_N=64
cpr_n64_GEN      = $(PYTHON) dv/tests/cpr_common/gen.py all 64
cpr_n64_SEEDS   := 1 2 3 4 5
cpr_n64_SIMS    := verilator sim

# Every seed runs in the simulator. Verilator runs only the seeds whose
# coverage no other run gives (dv/coverage/redundant.py).
cpr_n64_VERILATOR_SEEDS := 1 3 4
cpr_n64_DUT     := ib_cpr
cpr_n64_TIMEOUT := 1200
