// =============================================================================
// hmk_cfg_if.sv
// Voted configuration and port state broadcast
// =============================================================================

interface hmk_cfg_if;
  import hmk_pkg::*;

  cfg_t                 cfg;

  // Enabled, link up and not masked
  logic [NUM_PORTS-1:0] port_live;

  modport fault(output cfg, output port_live);
  modport unit(input cfg, input port_live);
endinterface
