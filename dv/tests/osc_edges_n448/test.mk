# =============================================================================
# test.mk : impulses on both block edges, N = 448
# =============================================================================

osc_edges_n448_FILES   := dv/tb/ib_watchdog.sv dv/tests/osc_common/tb_osc_edges.sv
osc_edges_n448_TOP     := tb_osc_edges
osc_edges_n448_DEFINES := IB_N=448
osc_edges_n448_GEN      = $(PYTHON) dv/tests/osc_common/gen.py --n 448
osc_edges_n448_SIMS    := verilator sim
osc_edges_n448_DUT     := ib_osc
