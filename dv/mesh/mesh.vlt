`verilator_config
// ============================================================================
// mesh.vlt : Verilator settings for the mesh testbench
// ============================================================================

// Routers, stops and endpoint models stay modules of their own rather than
// being flattened into the mesh, which cuts the C++ by about a fifth
no_inline -module "jv_router"
no_inline -module "jv_mesh_stop"
no_inline -module "tb_ep_src"
no_inline -module "tb_ep_sink"
