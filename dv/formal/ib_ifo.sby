[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --unroll-limit 100000 -DSYNTHESIS -DIB_N=64 --top ib_ifo_formal ib_pkg.sv ib_cdc_satsum.sv ib_ifo_lane.sv ib_ifo.sv ib_ifo_formal.sv
prep -top ib_ifo_formal

[files]
../../rtl/common/ib_pkg.sv
../../rtl/cdc/ib_cdc_satsum.sv
../../rtl/ifo/ib_ifo_lane.sv
../../rtl/ifo/ib_ifo.sv
ib_ifo_formal.sv
