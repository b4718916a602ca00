# =============================================================================
# test.mk : full chain with 21 equalizer taps
# =============================================================================

top_chain_t21_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                         dv/tests/top_common/tb_top.sv
top_chain_t21_TOP     := tb_top
top_chain_t21_DEFINES := IB_N=64 IB_EQ_TAPS=21
top_chain_t21_GEN      = $(PYTHON) dv/tests/top_common/gen.py chain --taps 21
top_chain_t21_SIMS    := sim
top_chain_t21_SEEDS   := 1
top_chain_t21_DUT     := ib_rxeq_top
