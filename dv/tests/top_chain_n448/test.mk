# =============================================================================
# test.mk : full chain at N = 448 under every gap pattern, with latencies
# =============================================================================

top_chain_n448_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                          dv/tests/top_common/tb_top.sv
top_chain_n448_TOP     := tb_top
top_chain_n448_DEFINES := IB_N=448
top_chain_n448_GEN      = $(PYTHON) dv/tests/top_common/gen.py chain --n 448
top_chain_n448_SIMS    := sim
top_chain_n448_SEEDS   := 1
top_chain_n448_DUT     := ib_rxeq_top
