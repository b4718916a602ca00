# =============================================================================
# test.mk : cycle slips over 2^20 symbols at BER 1e-3
# =============================================================================

top_lock_slips_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                            dv/tests/top_lock_common/tb_top_lock.sv
top_lock_slips_TOP     := tb_top_lock
top_lock_slips_DEFINES := IB_N=64
top_lock_slips_GEN      = $(PYTHON) dv/tests/top_lock_common/gen.py slips
top_lock_slips_SIMS    := sim
top_lock_slips_DUT     := ib_rxeq_top
top_lock_slips_TIMEOUT := 3600
# The whole chain runs in the simulator only, to keep continuous integration
# inside its time. The top-level tests that coverage needs also run in
# Verilator.
