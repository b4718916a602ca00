# =============================================================================
# test.mk : residual CFO with a quadrant step at a word seam
# =============================================================================

top_cfo_seam_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                      dv/tests/top_common/tb_top.sv
top_cfo_seam_TOP     := tb_top
top_cfo_seam_DEFINES := IB_N=64
top_cfo_seam_GEN      = $(PYTHON) dv/tests/top_common/gen.py cfo
top_cfo_seam_SIMS    := sim verilator
top_cfo_seam_DUT     := ib_rxeq_top

# One Verilator model serves every top-level test at N = 64, and one seed is
# run in it
top_cfo_seam_VERILATOR_BUILD := top_n64
top_cfo_seam_VERILATOR_FLAGS := $(TOP_VERILATOR_FLAGS)
top_cfo_seam_VERILATOR_SEEDS := 1
