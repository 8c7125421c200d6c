// =============================================================================
// hmk_fabric_tb.vlt
// Simulator build settings of the fabric bench
// =============================================================================

`verilator_config

// One model serves the four routers, so the router is compiled once
hier_block -module "hmk_router"
