# =============================================================================
# test.mk : SNR estimate and LLR scale below the lock threshold
# =============================================================================

top_lock_snr_low_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                            dv/tests/top_lock_common/tb_top_lock.sv
top_lock_snr_low_TOP     := tb_top_lock
top_lock_snr_low_DEFINES := IB_N=64
top_lock_snr_low_GEN      = $(PYTHON) dv/tests/top_lock_common/gen_acq.py snrlow
top_lock_snr_low_SIMS    := sim
top_lock_snr_low_DUT     := ib_rxeq_top
top_lock_snr_low_TIMEOUT := 1800
# The whole chain runs in the simulator only, to keep continuous integration
# inside its time. The top-level tests that coverage needs also run in
# Verilator.
