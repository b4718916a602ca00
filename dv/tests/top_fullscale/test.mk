# =============================================================================
# test.mk : full-scale codes on all four lanes
# =============================================================================

top_fullscale_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                      dv/tests/top_common/tb_top.sv
top_fullscale_TOP     := tb_top
top_fullscale_DEFINES := IB_N=64
top_fullscale_GEN      = $(PYTHON) dv/tests/top_common/gen.py fullscale
top_fullscale_SIMS    := sim verilator
# Four-state, so that an unknown value reaching the LLR port is seen
top_fullscale_DUT     :=

# One Verilator model serves every top-level test at N = 64, and one seed is
# run in it
top_fullscale_VERILATOR_BUILD := top_n64
top_fullscale_VERILATOR_FLAGS := $(TOP_VERILATOR_FLAGS)
top_fullscale_VERILATOR_SEEDS := 1
