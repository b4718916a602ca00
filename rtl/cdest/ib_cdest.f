// =============================================================================
// ib_cdest.f : coefficient generator file list, paths relative to this file
// =============================================================================

../common/ib_pkg.sv
../common/ib_regs_pkg.sv
ib_cdest_pkg.sv
ib_cdest_table_pkg.sv
ib_cdest_store.sv
ib_cdest_phasor.sv
ib_cdest_bfly.sv
ib_cdest.sv
