# =============================================================================
# test.mk : acquisition from reset over a grid of launches
# =============================================================================

top_acq_grid_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                          dv/tests/top_lock_common/tb_top_lock.sv
top_acq_grid_TOP     := tb_top_lock
top_acq_grid_DEFINES := IB_N=64
top_acq_grid_GEN      = $(PYTHON) dv/tests/top_acq_grid/gen.py --n 64
top_acq_grid_SIMS    := sim
top_acq_grid_DUT     := ib_rxeq_top
top_acq_grid_TIMEOUT := 3600
# The whole chain runs in the simulator only, to keep continuous integration
# inside its time. The top-level tests that coverage needs also run in
# Verilator.
