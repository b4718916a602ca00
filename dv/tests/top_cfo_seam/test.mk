# =============================================================================
# test.mk : residual CFO with a quadrant step at a word seam
# =============================================================================

top_cfo_seam_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                      dv/tests/top_common/tb_top.sv
top_cfo_seam_TOP     := tb_top
top_cfo_seam_DEFINES := IB_N=64
top_cfo_seam_GEN      = $(PYTHON) dv/tests/top_common/gen.py cfo
top_cfo_seam_SIMS    := sim
top_cfo_seam_DUT     := ib_rxeq_top
# The whole chain runs in the simulator only, because its Verilator build
# takes well over the time limit of a test
