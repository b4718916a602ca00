# =============================================================================
# test.mk : lock after the switch to RDE with WD 9
# =============================================================================

top_lock_converge_wd9_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                                   dv/tests/top_lock_common/tb_top_lock.sv
top_lock_converge_wd9_TOP     := tb_top_lock
top_lock_converge_wd9_DEFINES := IB_N=64 IB_WD=9
top_lock_converge_wd9_GEN      = $(PYTHON) dv/tests/top_lock_common/gen_converge.py converge_wd9
top_lock_converge_wd9_SIMS    := sim
top_lock_converge_wd9_DUT     := ib_rxeq_top
top_lock_converge_wd9_TIMEOUT := 1800
# Run by make long, outside continuous integration.
