# =============================================================================
# test.mk : CFO preset kept out of commits while locked
# =============================================================================

top_cfo_preset_commit_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                                 dv/tests/top_lock_common/tb_top_lock.sv
top_cfo_preset_commit_TOP     := tb_top_lock
top_cfo_preset_commit_DEFINES := IB_N=64
top_cfo_preset_commit_GEN      = $(PYTHON) dv/tests/top_lock_common/gen_single.py cfopreset
top_cfo_preset_commit_SIMS    := sim
top_cfo_preset_commit_DUT     := ib_rxeq_top
top_cfo_preset_commit_TIMEOUT := 1800
# The whole chain runs in the simulator only, to keep continuous integration
# inside its time. The top-level tests that coverage needs also run in
# Verilator.
