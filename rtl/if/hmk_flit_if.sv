// =============================================================================
// hmk_flit_if.sv
// Flit stream without backpressure, link receive to buffer
// =============================================================================

interface hmk_flit_if;
  import hmk_pkg::*;

  logic             valid;
  logic  [VC_W-1:0] vc;
  flit_t            flit;

  modport source(output valid, output vc, output flit);
  modport sink(input valid, input vc, input flit);
  modport monitor(input valid, input vc, input flit);
endinterface
