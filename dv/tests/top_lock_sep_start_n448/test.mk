# =============================================================================
# test.mk : no CFO run until the chosen start is measured, N = 448
# =============================================================================

top_lock_sep_start_n448_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                                     dv/tests/top_lock_common/tb_top_lock.sv
top_lock_sep_start_n448_TOP     := tb_top_lock
top_lock_sep_start_n448_DEFINES := IB_N=448
top_lock_sep_start_n448_GEN      = $(PYTHON) dv/tests/top_lock_common/gen_acq.py sepstart448
top_lock_sep_start_n448_SIMS    := sim
top_lock_sep_start_n448_DUT     := ib_rxeq_top
top_lock_sep_start_n448_TIMEOUT := 3600
# The whole chain runs in the simulator only, to keep continuous integration
# inside its time.
