[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions --ignore-timing -DIB_N=64 --top ib_regs_bank ib_pkg.sv ib_regs_pkg.sv ib_regs_bank.sv
read_slang --unroll-limit 1000000 -DSYNTHESIS -DIB_N=64 --top ib_cdc_bank_formal ib_pkg.sv ib_regs_pkg.sv ib_cdc_satsum.sv ib_cmul_lane.sv ib_cmul.sv ib_cdc_bank_formal.sv
prep -top ib_cdc_bank_formal

[files]
../../rtl/common/ib_pkg.sv
../../rtl/common/ib_regs_pkg.sv
../../rtl/regs/ib_regs_bank.sv
../../rtl/cdc/ib_cdc_satsum.sv
../../rtl/cmul/ib_cmul_lane.sv
../../rtl/cmul/ib_cmul.sv
ib_cdc_bank_formal.sv
