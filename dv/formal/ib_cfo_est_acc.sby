[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit 1000000 -DSYNTHESIS -DIB_N=64 --top ib_cfo_est_acc_formal ib_pkg.sv ib_regs_pkg.sv ib_const_pkg.sv ib_stage_tag.sv ib_cdc_satsum.sv ib_cpr_pkg.sv ib_cfo_table_pkg.sv ib_cfo_pkg.sv ib_sum_tree.sv ib_cfo_est_lane.sv ib_cfo_cordic.sv ib_cfo_est.sv ib_cfo_loop.sv ib_cfo_lane.sv ib_cfo_fine.sv ib_cfo_keep.sv ib_cfo.sv ib_cfo_est_acc_formal.sv

# The passes of prep without its two design checks, which take close to a
# minute on the two copies. The model step of the proof checks the design.
hierarchy -top ib_cfo_est_acc_formal
proc
opt_expr -keepdc
opt_clean
opt -noff -keepdc
wreduce -keepdc
opt_clean

# Accumulator reset value of the second copy, all zeros and all ones swapped.
# The reset is still a multiplexer here, so it is folded into the four
# flip-flops of the accumulator first.
select -set acc w:u_alt.u_est.acc_r %ci1 t:$dff %i
select -assert-count 4 @acc
opt_dff @acc
select -set acc w:u_alt.u_est.acc_r %ci1 t:$sdffe %i
select -set acc_zero @acc r:SRST_VALUE=42'h0 %i
select -set acc_ones @acc r:SRST_VALUE=42'h3ffffffffff %i
select -assert-count 4 @acc_zero @acc_ones %u
setparam -set SRST_VALUE 42'h3ffffffffff @acc_zero
setparam -set SRST_VALUE 42'h0 @acc_ones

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
