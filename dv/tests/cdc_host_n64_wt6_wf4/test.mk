# =============================================================================
# test.mk : host banks on channel data, N 64, WD 11, WT 6, WF 4
# =============================================================================

cdc_host_n64_wt6_wf4_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/cdc_host_n64_wt6_wf4/tb_cdc_host_n64_wt6_wf4.sv
cdc_host_n64_wt6_wf4_DEFINES := IB_N=64 IB_WD=11 IB_WT=6 IB_WF=4
cdc_host_n64_wt6_wf4_GEN      = $(PYTHON) dv/tests/cdc_host_n64_wt6_wf4/gen.py
cdc_host_n64_wt6_wf4_SIMS    := sim
cdc_host_n64_wt6_wf4_DUT     := ib_cdc
