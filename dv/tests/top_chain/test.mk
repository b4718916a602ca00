# =============================================================================
# test.mk : full chain under every gap pattern
# =============================================================================

top_chain_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                      dv/tests/top_common/tb_top.sv
top_chain_TOP     := tb_top
top_chain_DEFINES := IB_N=64
top_chain_GEN      = $(PYTHON) dv/tests/top_common/gen.py chain
top_chain_SIMS    := sim
top_chain_SEEDS   := 1 2
top_chain_DUT     := ib_rxeq_top
# The whole chain runs in the simulator only, because its Verilator build
# takes well over the time limit of a test
