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

  // The flit spent a downstream credit. The port may be live again when a
  // flit granted without one arrives, so the output queue cannot tell.
  logic       paid;

  modport xbar(output valid, output word, output coming, output paid);
  modport outq(input valid, input word, input coming, input paid);
endinterface
