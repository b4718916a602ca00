# =============================================================================
# test.mk : no CFO run after a recovery until the outputs are measured
# =============================================================================

top_lock_sep_singular_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                                   dv/tests/top_lock_common/tb_top_lock.sv
top_lock_sep_singular_TOP     := tb_top_lock
top_lock_sep_singular_DEFINES := IB_N=64
top_lock_sep_singular_GEN      = $(PYTHON) dv/tests/top_lock_common/gen_acq.py sepsingular
top_lock_sep_singular_SIMS    := sim
top_lock_sep_singular_DUT     := ib_rxeq_top
top_lock_sep_singular_TIMEOUT := 1800
# The whole chain runs in the simulator only, to keep continuous integration
# inside its time.
