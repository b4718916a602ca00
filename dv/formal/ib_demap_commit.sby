[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --unroll-limit 1000000 -DSYNTHESIS -DIB_N=64 --top ib_demap_commit_formal ib_pkg.sv ib_regs_pkg.sv ib_const_pkg.sv ib_stage_tag.sv ib_cdc_satsum.sv ib_sum_tree.sv ib_demap_table_pkg.sv ib_demap_snr_lane.sv ib_demap_snr_avg.sv ib_demap_snr.sv ib_demap_lane.sv ib_demap.sv ib_demap_commit_formal.sv
prep -top ib_demap_commit_formal

[files]
../../rtl/common/ib_pkg.sv
../../rtl/common/ib_regs_pkg.sv
../../rtl/common/ib_const_pkg.sv
../../rtl/common/ib_stage_tag.sv
../../rtl/cdc/ib_cdc_satsum.sv
../../rtl/cfo/ib_sum_tree.sv
../../rtl/demap/ib_demap_table_pkg.sv
../../rtl/demap/ib_demap_snr_lane.sv
../../rtl/demap/ib_demap_snr_avg.sv
../../rtl/demap/ib_demap_snr.sv
../../rtl/demap/ib_demap_lane.sv
../../rtl/demap/ib_demap.sv
ib_demap_commit_formal.sv
