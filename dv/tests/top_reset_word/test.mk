# =============================================================================
# test.mk : chip reset in the clock of an LLR word
# =============================================================================

top_reset_word_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                          dv/tests/top_common/tb_top.sv
top_reset_word_TOP     := tb_top
top_reset_word_DEFINES := IB_N=64
top_reset_word_GEN      = $(PYTHON) dv/tests/top_common/gen.py resetword
top_reset_word_SIMS    := sim
top_reset_word_SEEDS   := 1
top_reset_word_DUT     := ib_rxeq_top
