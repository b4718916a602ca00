# =============================================================================
# test.mk : loss of lock on a dropout and an overflow, interrupts
# =============================================================================

top_lock_loss_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                         dv/tests/top_lock_common/tb_top_lock.sv
top_lock_loss_TOP     := tb_top_lock
top_lock_loss_DEFINES := IB_N=64
top_lock_loss_GEN      = $(PYTHON) dv/tests/top_lock_common/gen_acq.py loss
top_lock_loss_SIMS    := sim verilator
top_lock_loss_DUT     := ib_rxeq_top
top_lock_loss_TIMEOUT := 1800

# One Verilator model of this testbench serves the top-level tests at N = 64
# that coverage needs, and one seed is run in it
top_lock_loss_VERILATOR_BUILD := top_lock_n64
top_lock_loss_VERILATOR_FLAGS := $(TOP_VERILATOR_FLAGS)
top_lock_loss_VERILATOR_SEEDS := 1
