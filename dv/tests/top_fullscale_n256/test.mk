# =============================================================================
# test.mk : full-scale codes on all four lanes at N = 256
# =============================================================================

top_fullscale_n256_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                              dv/tests/top_common/tb_top.sv
top_fullscale_n256_TOP     := tb_top
top_fullscale_n256_DEFINES := IB_N=256
top_fullscale_n256_GEN      = $(PYTHON) dv/tests/top_common/gen.py fullscale --n 256
top_fullscale_n256_SIMS    := sim
top_fullscale_n256_SEEDS   := 1
# Four-state, so that an unknown value reaching the LLR port is seen
top_fullscale_n256_DUT     :=
