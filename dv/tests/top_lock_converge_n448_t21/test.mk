# =============================================================================
# test.mk : lock after the switch to RDE at N = 448, 21 taps
# =============================================================================

top_lock_converge_n448_t21_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                                        dv/tests/top_lock_common/tb_top_lock.sv
top_lock_converge_n448_t21_TOP     := tb_top_lock
top_lock_converge_n448_t21_DEFINES := IB_N=448 IB_EQ_TAPS=21
top_lock_converge_n448_t21_GEN      = $(PYTHON) dv/tests/top_lock_common/gen_converge.py converge_n448_t21
top_lock_converge_n448_t21_SIMS    := sim
top_lock_converge_n448_t21_DUT     := ib_rxeq_top
top_lock_converge_n448_t21_TIMEOUT := 1800
# Run by make long, outside continuous integration.
