# =============================================================================
# test.mk : timing NCO preset seen through the LLRs
# =============================================================================

top_timing_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                      dv/tests/top_common/tb_top.sv
top_timing_TOP     := tb_top
top_timing_DEFINES := IB_N=64
top_timing_GEN      = $(PYTHON) dv/tests/top_common/gen.py timing
top_timing_SIMS    := sim verilator
top_timing_DUT     := ib_rxeq_top

# One Verilator model serves every top-level test at N = 64, and one seed is
# run in it
top_timing_VERILATOR_BUILD := top_n64
top_timing_VERILATOR_FLAGS := $(TOP_VERILATOR_FLAGS)
top_timing_VERILATOR_SEEDS := 1
