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

  // Fault: truncate the packet of the VC
  logic [NUM_VCS-1:0] truncate;

  modport buffer(output busy, output forward, input truncate);
  modport route(output hold);
  modport fault(input busy, input forward, input hold, output truncate);
endinterface
