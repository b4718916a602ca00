[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DIB_N=16 --top ib_tr_gearbox_formal ib_pkg.sv ib_tr_coef_pkg.sv ib_tr_pkg.sv ib_tr_gearbox.sv ib_tr_gearbox_formal.sv
prep -top ib_tr_gearbox_formal

[files]
../../rtl/common/ib_pkg.sv
../../rtl/tr/ib_tr_coef_pkg.sv
../../rtl/tr/ib_tr_pkg.sv
../../rtl/tr/ib_tr_gearbox.sv
ib_tr_gearbox_formal.sv
