# =============================================================================
# test.mk : lock time from reset over launches, offsets and SNRs
# =============================================================================

# Cases by tag, the loop probe and the float chain of the lock-time tests,
# for example make test-top_lock_time LOCK_CASES=acq3,acq9 LOCK_PROBE=256 LOCK_FLOAT=1
LOCK_SELECT = $(if $(LOCK_CASES),--cases $(LOCK_CASES)) $(if $(LOCK_PROBE),--probe $(LOCK_PROBE)) \
              $(if $(LOCK_FLOAT),--float)

top_lock_time_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                            dv/tests/top_lock_common/tb_top_lock.sv
top_lock_time_TOP     := tb_top_lock
top_lock_time_DEFINES := IB_N=64
top_lock_time_GEN      = $(PYTHON) dv/tests/top_lock_common/gen.py locktime $(LOCK_SELECT)
top_lock_time_SIMS    := sim
top_lock_time_DUT     := ib_rxeq_top
top_lock_time_TIMEOUT := 3600
# The whole chain runs in the simulator only, to keep continuous integration
# inside its time. The top-level tests that coverage needs also run in
# Verilator.
