# =============================================================================
# test.mk : no lock below the threshold or with a wrong dispersion
# =============================================================================

top_lock_nolock_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                           dv/tests/top_lock_common/tb_top_lock.sv
top_lock_nolock_TOP     := tb_top_lock
top_lock_nolock_DEFINES := IB_N=64
top_lock_nolock_GEN      = $(PYTHON) dv/tests/top_lock_common/gen.py nolock
top_lock_nolock_SIMS    := sim
top_lock_nolock_DUT     := ib_rxeq_top
top_lock_nolock_TIMEOUT := 1800
# The whole chain runs in the simulator only, because its Verilator build
# takes well over the time limit of a test
