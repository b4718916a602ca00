# =============================================================================
# test.mk : timing NCO preset seen through the LLRs
# =============================================================================

top_timing_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                      dv/tests/top_common/tb_top.sv
top_timing_TOP     := tb_top
top_timing_DEFINES := IB_N=64
top_timing_GEN      = $(PYTHON) dv/tests/top_common/gen.py timing
top_timing_SIMS    := sim
top_timing_DUT     := ib_rxeq_top
# The whole chain runs in the simulator only, because its Verilator build
# takes well over the time limit of a test
