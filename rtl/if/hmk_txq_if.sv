// =============================================================================
// hmk_txq_if.sv
// Output queue to link transmitter, valid and ready
// =============================================================================

interface hmk_txq_if;
  import hmk_pkg::*;

  logic             valid;
  logic             ready;
  logic  [VC_W-1:0] vc;
  flit_t            flit;

  modport source(output valid, output vc, output flit, input ready);
  modport sink(input valid, input vc, input flit, output ready);
  modport monitor(input valid, input vc, input flit, input ready);
endinterface
