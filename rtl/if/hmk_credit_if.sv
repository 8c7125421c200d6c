// =============================================================================
// hmk_credit_if.sv
// One credit per cycle for one VC
// =============================================================================

interface hmk_credit_if;
  import hmk_pkg::*;

  logic            valid;
  logic [VC_W-1:0] vc;

  modport source(output valid, output vc);
  modport sink(input valid, input vc);
  modport monitor(input valid, input vc);
endinterface
