`verilator_config
// ============================================================================
// sim.vlt : Verilator settings for the array testbenches
// ============================================================================

// Every tile is the same module, so it is kept as one model shared by all
// nodes instead of being flattened into each node's specialization
no_inline -module "jv_tile"
no_inline -module "jv_core"
no_inline -module "jv_vec"
no_inline -module "jv_vlane"
