// =============================================================================
// hier.vlt : hierarchical blocks of the Verilator top-level build
// =============================================================================

`verilator_config

// Modules without parameters only. They are built once and shared by every
// instance. The current release inlines a parameterized block again in the
// top model, so listing one would only add a build.
hier_block -module "ib_tr_lane"
hier_block -module "ib_cfo_lane"
hier_block -module "ib_cmul_lane"
hier_block -module "ib_cpr_pol"
hier_block -module "ib_fe_dc"
hier_block -module "ib_fe_agc"
hier_block -module "ib_fe_iq"
