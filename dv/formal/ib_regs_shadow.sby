[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DIB_N=64 --top ib_regs_shadow_formal ib_pkg.sv ib_regs_pkg.sv ib_regs_shadow.sv ib_regs_shadow_formal.sv
prep -top ib_regs_shadow_formal

[files]
../../rtl/common/ib_pkg.sv
../../rtl/common/ib_regs_pkg.sv
../../rtl/regs/ib_regs_shadow.sv
ib_regs_shadow_formal.sv
