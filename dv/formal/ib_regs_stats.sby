[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions --ignore-timing -DIB_N=64 --top ib_regs_stats ib_pkg.sv ib_regs_pkg.sv ib_regs_stats.sv
read_slang -DIB_N=64 --top ib_regs_stats_formal ib_pkg.sv ib_regs_pkg.sv ib_regs_stats_formal.sv
prep -top ib_regs_stats_formal

[files]
../../rtl/common/ib_pkg.sv
../../rtl/common/ib_regs_pkg.sv
../../rtl/regs/ib_regs_stats.sv
ib_regs_stats_formal.sv
