# =============================================================================
# test.mk : lock after the switch to RDE at N = 256
# =============================================================================

top_lock_converge_n256_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                                    dv/tests/top_lock_common/tb_top_lock.sv
top_lock_converge_n256_TOP     := tb_top_lock
top_lock_converge_n256_DEFINES := IB_N=256
top_lock_converge_n256_GEN      = $(PYTHON) dv/tests/top_lock_common/gen_converge.py converge_n256
top_lock_converge_n256_SIMS    := sim
top_lock_converge_n256_DUT     := ib_rxeq_top
top_lock_converge_n256_TIMEOUT := 1800
# The whole chain runs in the simulator only, to keep continuous integration
# inside its time.
