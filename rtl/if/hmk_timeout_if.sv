// =============================================================================
// hmk_timeout_if.sv
// Packet timeout per input VC of one port
// =============================================================================

interface hmk_timeout_if;
  import hmk_pkg::*;

  // Buffer: a packet is open or its head waits at the front
  logic [NUM_VCS-1:0] busy;

  // Buffer: a flit of the VC left this cycle
  logic [NUM_VCS-1:0] forward;

  // Route: the head waits under the VC0 ingress hold, timer suspended
  logic [NUM_VCS-1:0] hold;

  // Route: a table-addressed VC0 head requests or owns the VC0 of this port
  logic               vc0_claim;
  logic [ PORT_W-1:0] vc0_claim_port;

  // Fault: truncate the packet of the VC
  logic [NUM_VCS-1:0] truncate;

  modport buffer(output busy, output forward, input truncate);
  modport route(output hold, output vc0_claim, output vc0_claim_port);
  modport fault(
      input busy,
      input forward,
      input hold,
      input vc0_claim,
      input vc0_claim_port,
      output truncate
  );
endinterface
