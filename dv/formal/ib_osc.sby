[tasks]
n64
n112

[options]
n64: mode prove
n64: depth 2
n112: mode bmc
n112: depth 4

[engines]
smtbmc yices

[script]
n64: read_slang -DSYNTHESIS -DIB_N=64 --top ib_osc_formal ib_pkg.sv ib_osc.sv ib_osc_formal.sv
n112: read_slang -DSYNTHESIS -DIB_N=112 --top ib_osc_formal ib_pkg.sv ib_osc.sv ib_osc_formal.sv
prep -top ib_osc_formal

[files]
../../rtl/common/ib_pkg.sv
../../rtl/osc/ib_osc.sv
ib_osc_formal.sv
