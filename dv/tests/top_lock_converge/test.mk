# =============================================================================
# test.mk : lock after the switch to RDE, named and random links
# =============================================================================

top_lock_converge_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                               dv/tests/top_lock_common/tb_top_lock.sv
top_lock_converge_TOP     := tb_top_lock
top_lock_converge_DEFINES := IB_N=64
top_lock_converge_GEN      = $(PYTHON) dv/tests/top_lock_common/gen_converge.py converge
top_lock_converge_SIMS    := sim
top_lock_converge_DUT     := ib_rxeq_top
top_lock_converge_TIMEOUT := 1800
# The whole chain runs in the simulator only, to keep continuous integration
# inside its time.
