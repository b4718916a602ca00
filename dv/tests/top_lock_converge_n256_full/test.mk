# =============================================================================
# test.mk : lock after the switch to RDE at N = 256, all draws
# =============================================================================

top_lock_converge_n256_full_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                                       dv/tests/top_lock_common/tb_top_lock.sv
top_lock_converge_n256_full_TOP     := tb_top_lock
top_lock_converge_n256_full_DEFINES := IB_N=256
top_lock_converge_n256_full_GEN      = $(PYTHON) dv/tests/top_lock_common/gen_converge.py converge_n256_full
top_lock_converge_n256_full_SIMS    := sim
top_lock_converge_n256_full_DUT     := ib_rxeq_top
top_lock_converge_n256_full_TIMEOUT := 1800
# Run by make long, outside continuous integration.
