// =============================================================================
// ib_rxeq.f : design file list, paths relative to this file
// =============================================================================

// Packages
common/ib_pkg.sv
common/ib_regs_pkg.sv
