# =============================================================================
# test.mk : frequency pull-in at both range edges with phase noise
# =============================================================================

top_cfo_loop_edge_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                               dv/tests/top_lock_common/tb_top_lock.sv
top_cfo_loop_edge_TOP     := tb_top_lock
top_cfo_loop_edge_DEFINES := IB_N=64
top_cfo_loop_edge_GEN      = $(PYTHON) dv/tests/top_lock_common/gen.py edge
# Every coverage point that it hits in Verilator is hit by other runs
# (dv/coverage/redundant.py), so it runs in the simulator only
top_cfo_loop_edge_SIMS    := sim
top_cfo_loop_edge_DUT     := ib_rxeq_top
top_cfo_loop_edge_TIMEOUT := 900

# One Verilator model of this testbench serves the top-level tests at N = 64
# that coverage needs, and one seed is run in it
top_cfo_loop_edge_VERILATOR_BUILD := top_lock_n64
top_cfo_loop_edge_VERILATOR_FLAGS := $(TOP_VERILATOR_FLAGS)
top_cfo_loop_edge_VERILATOR_SEEDS := 1
