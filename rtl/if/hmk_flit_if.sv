// =============================================================================
// hmk_flit_if.sv
// Flit stream without backpressure, link receive to buffer
// =============================================================================

interface hmk_flit_if;
  import hmk_pkg::*;

  logic             valid;
  logic  [VC_W-1:0] vc;
  flit_t            flit;

  // A data word is in the receive register and its CRC is still being
  // checked. The route unit may start a lookup on it.
  logic             unchecked;

  modport source(output valid, output unchecked, output vc, output flit);
  modport sink(input valid, input vc, input flit);
  modport lookahead(input unchecked, input vc, input flit);
  modport monitor(input valid, input unchecked, input vc, input flit);
endinterface
