# =============================================================================
# test.mk : CFO loop through a frequency step and a ramp
# =============================================================================

top_lock_cfo_step_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                             dv/tests/top_lock_common/tb_top_lock.sv
top_lock_cfo_step_TOP     := tb_top_lock
top_lock_cfo_step_DEFINES := IB_N=64
top_lock_cfo_step_GEN      = $(PYTHON) dv/tests/top_lock_common/gen_acq.py cfostep
top_lock_cfo_step_SIMS    := sim verilator
top_lock_cfo_step_DUT     := ib_rxeq_top
top_lock_cfo_step_TIMEOUT := 1800

# One Verilator model of this testbench serves the top-level tests at N = 64
# that coverage needs, and one seed is run in it
top_lock_cfo_step_VERILATOR_BUILD := top_lock_n64
top_lock_cfo_step_VERILATOR_FLAGS := $(TOP_VERILATOR_FLAGS)
top_lock_cfo_step_VERILATOR_SEEDS := 1
