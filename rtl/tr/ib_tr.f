// =============================================================================
// ib_tr.f : timing recovery files, paths relative to this file
// =============================================================================

ib_tr_coef_pkg.sv
ib_tr_pkg.sv
ib_tr_sum.sv
ib_tr_farrow.sv
ib_tr_lane.sv
ib_tr_nco.sv
ib_tr_gearbox.sv
ib_tr_ted.sv
ib_tr.sv
