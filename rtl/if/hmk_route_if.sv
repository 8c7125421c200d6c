// =============================================================================
// hmk_route_if.sv
// Route results of one input port to the allocators
// =============================================================================

interface hmk_route_if;
  import hmk_pkg::*;

  // Result for the head at the front of each VC
  logic     [NUM_VCS-1:0]              valid;
  logic     [NUM_VCS-1:0][ PORT_W-1:0] port;
  logic     [NUM_VCS-1:0][NUM_VCS-1:0] vc_mask;
  rewrite_t [NUM_VCS-1:0]              rewrite;

  // VC allocation succeeded for the head; route is consumed
  logic     [NUM_VCS-1:0]              ack;

  modport route(output valid, output port, output vc_mask, output rewrite, input ack);
  modport alloc(input valid, input port, input vc_mask, input rewrite, output ack);
endinterface
