# =============================================================================
# test.mk : single SNR_EST reads and their LLR scale, 10 to 24 dB
# =============================================================================

top_snr_single_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                          dv/tests/top_lock_common/tb_top_lock.sv
top_snr_single_TOP     := tb_top_lock
top_snr_single_DEFINES := IB_N=64
top_snr_single_GEN      = $(PYTHON) dv/tests/top_lock_common/gen_single.py single
top_snr_single_SIMS    := sim
top_snr_single_DUT     := ib_rxeq_top
top_snr_single_TIMEOUT := 2700

# The seven points play about 65,000 words, which take 13 to 18 minutes in
# the shared Verilator model and about one minute in the simulator, so the
# test runs in the simulator only.
