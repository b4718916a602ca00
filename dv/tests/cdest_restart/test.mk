# =============================================================================
# test.mk : generator across estimates, resets, restarts and scan loads
# =============================================================================

cdest_restart_FILES   := dv/tb/ib_watchdog.sv dv/tests/cdest_restart/tb_cdest_restart.sv
cdest_restart_TOP     := tb_cdest_restart
cdest_restart_DEFINES := IB_N=64
cdest_restart_GEN      = $(PYTHON) dv/tests/cdest_restart/gen.py 64
cdest_restart_SEEDS   := 1
cdest_restart_SIMS    := verilator sim
cdest_restart_DUT     := ib_cdest
