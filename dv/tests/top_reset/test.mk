# =============================================================================
# test.mk : each reset in mid-traffic
# =============================================================================

top_reset_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                      dv/tests/top_common/tb_top.sv
top_reset_TOP     := tb_top
top_reset_DEFINES := IB_N=64
top_reset_GEN      = $(PYTHON) dv/tests/top_common/gen.py reset
top_reset_SIMS    := sim verilator
top_reset_SEEDS   := 1 2
top_reset_DUT     := ib_rxeq_top

# One Verilator model serves every top-level test at N = 64, and one seed is
# run in it
top_reset_VERILATOR_BUILD := top_n64
top_reset_VERILATOR_FLAGS := $(TOP_VERILATOR_FLAGS)
top_reset_VERILATOR_SEEDS := 1
