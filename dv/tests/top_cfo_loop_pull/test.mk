# =============================================================================
# test.mk : frequency pull-in from 0 and +-1 GHz, loops closed
# =============================================================================

top_cfo_loop_pull_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                               dv/tests/top_lock_common/tb_top_lock.sv
top_cfo_loop_pull_TOP     := tb_top_lock
top_cfo_loop_pull_DEFINES := IB_N=64
top_cfo_loop_pull_GEN      = $(PYTHON) dv/tests/top_lock_common/gen.py pull
top_cfo_loop_pull_SIMS    := sim
top_cfo_loop_pull_DUT     := ib_rxeq_top
top_cfo_loop_pull_TIMEOUT := 900
# The whole chain runs in the simulator only, to keep continuous integration
# inside its time. The top-level tests that coverage needs also run in
# Verilator.
