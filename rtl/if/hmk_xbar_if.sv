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

  modport xbar(output valid, output word, output coming);
  modport outq(input valid, input word, input coming);
endinterface
