# =============================================================================
# test.mk : SNR estimate, LLR scale, lock, loss and restart
# =============================================================================

top_lock_ctrl_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                           dv/tests/top_lock_common/tb_top_lock.sv
top_lock_ctrl_TOP     := tb_top_lock
top_lock_ctrl_DEFINES := IB_N=64
top_lock_ctrl_GEN      = $(PYTHON) dv/tests/top_lock_common/gen.py lock
top_lock_ctrl_SIMS    := sim
top_lock_ctrl_DUT     := ib_rxeq_top
top_lock_ctrl_TIMEOUT := 900
# The whole chain runs in the simulator only, to keep continuous integration
# inside its time. The top-level tests that coverage needs also run in
# Verilator.
