# =============================================================================
# test.mk : lock time from reset at N = 256, full grid
# =============================================================================

top_lock_time_n256_full_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                                   dv/tests/top_lock_common/tb_top_lock.sv
top_lock_time_n256_full_TOP     := tb_top_lock
top_lock_time_n256_full_DEFINES := IB_N=256
top_lock_time_n256_full_GEN      = $(PYTHON) dv/tests/top_lock_common/gen.py locktime256full $(LOCK_SELECT)
top_lock_time_n256_full_SIMS    := sim
top_lock_time_n256_full_DUT     := ib_rxeq_top
top_lock_time_n256_full_TIMEOUT := 7200
# The whole chain runs in the simulator only, because its Verilator build
# takes well over the time limit of a test
