// =============================================================================
// hmk_cfg_if.sv
// Voted configuration and port state broadcast
// =============================================================================

interface hmk_cfg_if;
  import hmk_pkg::*;

  cfg_t                 cfg;

  // Enabled, link up and not masked
  logic [NUM_PORTS-1:0] port_live;

  // Declared dead, by the watchdog or the settle time, until the link is up
  // again. Raised in the cycle of the decision.
  logic [NUM_PORTS-1:0] port_dead;

  // Indexed by link group: VC0 heads bound for the group wait while the
  // group is closed
  logic [NUM_PORTS-1:0] vc0_closing;

  // Indexed by input port: table-addressed VC0 heads arriving on the port
  // wait while another link of its group drains what it received
  logic [NUM_PORTS-1:0] vc0_inflow_hold;

  modport fault(
      output cfg,
      output port_live,
      output port_dead,
      output vc0_closing,
      output vc0_inflow_hold
  );
  modport unit(input cfg, input port_live, input port_dead, input vc0_closing, input vc0_inflow_hold);
endinterface
