# =============================================================================
# test.mk : SNR estimate and LLR scale from the lock threshold up
# =============================================================================

top_lock_snr_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                        dv/tests/top_lock_common/tb_top_lock.sv
top_lock_snr_TOP     := tb_top_lock
top_lock_snr_DEFINES := IB_N=64
top_lock_snr_GEN      = $(PYTHON) dv/tests/top_lock_common/gen_acq.py snr
top_lock_snr_SIMS    := sim
top_lock_snr_DUT     := ib_rxeq_top
top_lock_snr_TIMEOUT := 1800
# The whole chain runs in the simulator only, to keep continuous integration
# inside its time. The top-level tests that coverage needs also run in
# Verilator.
