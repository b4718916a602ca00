# =============================================================================
# test.mk : full chain under every gap pattern
# =============================================================================

top_chain_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                      dv/tests/top_common/tb_top.sv
top_chain_TOP     := tb_top
top_chain_DEFINES := IB_N=64
top_chain_GEN      = $(PYTHON) dv/tests/top_common/gen.py chain
top_chain_SIMS    := sim verilator
top_chain_SEEDS   := 1 2
top_chain_DUT     := ib_rxeq_top

# One Verilator model serves every top-level test at N = 64, and one seed is
# run in it
top_chain_VERILATOR_BUILD := top_n64
top_chain_VERILATOR_FLAGS := $(TOP_VERILATOR_FLAGS)
top_chain_VERILATOR_SEEDS := 1
