// =============================================================================
// hmk_cfg_if.sv
// Voted configuration and port state broadcast
// =============================================================================

interface hmk_cfg_if;
  import hmk_pkg::*;

  cfg_t                 cfg;

  // Enabled, link up and not masked
  logic [NUM_PORTS-1:0] port_live;

  // Indexed by link group: VC0 heads routed into the group are held while a
  // re-enabled link waits for the group's VC0 to drain
  logic [NUM_PORTS-1:0] vc0_closing;

  modport fault(output cfg, output port_live, output vc0_closing);
  modport unit(input cfg, input port_live, input vc0_closing);
endinterface
