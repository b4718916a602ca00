# =============================================================================
# test.mk : 45-degree launch from reset without a wrong CFO load
# =============================================================================

top_lock_launch45_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                             dv/tests/top_lock_common/tb_top_lock.sv
top_lock_launch45_TOP     := tb_top_lock
top_lock_launch45_DEFINES := IB_N=64
top_lock_launch45_GEN      = $(PYTHON) dv/tests/top_lock_common/gen_acq.py launch45
top_lock_launch45_SIMS    := sim
top_lock_launch45_DUT     := ib_rxeq_top
top_lock_launch45_TIMEOUT := 1800
# The whole chain runs in the simulator only, to keep continuous integration
# inside its time. The top-level tests that coverage needs also run in
# Verilator.
