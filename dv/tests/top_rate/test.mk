# =============================================================================
# test.mk : symbol rate at, above and below the limit
# =============================================================================

top_rate_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                      dv/tests/top_common/tb_top.sv
top_rate_TOP     := tb_top
top_rate_DEFINES := IB_N=64
top_rate_GEN      = $(PYTHON) dv/tests/top_common/gen.py rate
top_rate_SIMS    := sim verilator
top_rate_DUT     := ib_rxeq_top

# One Verilator model serves every top-level test at N = 64, and one seed is
# run in it
top_rate_VERILATOR_BUILD := top_n64
top_rate_VERILATOR_FLAGS := $(TOP_VERILATOR_FLAGS)
top_rate_VERILATOR_SEEDS := 1
