# =============================================================================
# test.mk : timing loop at N = 64, one scenario per seed
# =============================================================================
# Seeds 1 and 2 track a sampling-clock offset of +100 and -100 ppm with
# sinusoidal jitter, seed 3 runs freeze, hold, restart and a preset, and seeds
# 4 and 5 lock both polarizations halfway, at +100 ppm without jitter (period
# spread) and at -100 ppm with jitter

tr_loop_FILES   := dv/tb/ib_watchdog.sv dv/tests/tr_common/tb_tr_loop.sv
tr_loop_TOP     := tb_tr_loop
tr_loop_DEFINES := IB_N=64
tr_loop_GEN      = $(PYTHON) dv/tests/tr_common/gen_loop.py 64
tr_loop_SEEDS   := 1 2 3 4 5
tr_loop_SIMS    := sim verilator

# Every seed runs in the simulator. Verilator runs only the seeds whose
# coverage no other run gives (dv/coverage/redundant.py).
tr_loop_VERILATOR_SEEDS := 4
tr_loop_DUT     := ib_tr
tr_loop_TIMEOUT := 900
