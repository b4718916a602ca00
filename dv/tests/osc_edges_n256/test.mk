# =============================================================================
# test.mk : impulses on both block edges, N = 256
# =============================================================================

osc_edges_n256_FILES   := dv/tb/ib_watchdog.sv dv/tests/osc_common/tb_osc_edges.sv
osc_edges_n256_TOP     := tb_osc_edges
osc_edges_n256_DEFINES := IB_N=256
osc_edges_n256_GEN      = $(PYTHON) dv/tests/osc_common/gen.py --n 256
osc_edges_n256_SIMS    := verilator sim
osc_edges_n256_DUT     := ib_osc
