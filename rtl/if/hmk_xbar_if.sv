// =============================================================================
// hmk_xbar_if.sv
// Crossbar output to one output queue
// =============================================================================

interface hmk_xbar_if;
  import hmk_pkg::*;

  logic       valid;
  xbar_word_t word;

  // A flit may arrive in the next cycle
  logic       coming;

`ifdef HMK_LARGE
  // The flit spent a downstream credit. The large build passes every flit of
  // a dead port's owner without one, and the port may be live again on arrival.
  logic       paid;

  modport xbar(output valid, output word, output coming, output paid);
  modport outq(input valid, input word, input coming, input paid);
`else
  modport xbar(output valid, output word, output coming);
  modport outq(input valid, input word, input coming);
`endif
endinterface
