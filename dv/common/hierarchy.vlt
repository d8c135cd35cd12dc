// =============================================================================
// hierarchy.vlt : hierarchical blocks of the Verilator test models
// =============================================================================

`verilator_config

hier_block -module "oq_column"
