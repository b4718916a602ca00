[options]
mode prove

[engines]
abc pdr

[script]
read_slang --unroll-limit 1000000 -DSYNTHESIS -DIB_N=64 --top ib_cfo_est_acc_formal ib_pkg.sv ib_regs_pkg.sv ib_const_pkg.sv ib_stage_tag.sv ib_cdc_satsum.sv ib_cpr_pkg.sv ib_cfo_table_pkg.sv ib_cfo_pkg.sv ib_sum_tree.sv ib_cfo_est_lane.sv ib_cfo_cordic.sv ib_cfo_est.sv ib_cfo_loop.sv ib_cfo_lane.sv ib_cfo_fine.sv ib_cfo_keep.sv ib_cfo.sv ib_cfo_est_acc_formal.sv
prep -top ib_cfo_est_acc_formal

[files]
../../rtl/common/ib_pkg.sv
../../rtl/common/ib_regs_pkg.sv
../../rtl/common/ib_const_pkg.sv
../../rtl/common/ib_stage_tag.sv
../../rtl/cdc/ib_cdc_satsum.sv
../../rtl/cpr/ib_cpr_pkg.sv
../../rtl/cfo/ib_cfo_table_pkg.sv
../../rtl/cfo/ib_cfo_pkg.sv
../../rtl/cfo/ib_sum_tree.sv
../../rtl/cfo/ib_cfo_est_lane.sv
../../rtl/cfo/ib_cfo_cordic.sv
../../rtl/cfo/ib_cfo_est.sv
../../rtl/cfo/ib_cfo_loop.sv
../../rtl/cfo/ib_cfo_lane.sv
../../rtl/cfo/ib_cfo_fine.sv
../../rtl/cfo/ib_cfo_keep.sv
../../rtl/cfo/ib_cfo.sv
ib_cfo_est_acc_formal.sv
