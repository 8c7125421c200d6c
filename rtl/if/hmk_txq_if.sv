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

  // A flit may be offered in the next cycle. Management on port 0 has no
  // control words to hold back and does not read it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic             coming;
  /* verilator lint_on UNUSEDSIGNAL */

  modport source(output valid, output vc, output flit, output coming, input ready);
  modport sink(input valid, input vc, input flit, input coming, output ready);
  modport monitor(input valid, input vc, input flit, input coming, input ready);
endinterface
