// =============================================================================
// hmk_xbar_if.sv
// Crossbar output to one output queue
// =============================================================================

interface hmk_xbar_if;
  import hmk_pkg::*;

  logic       valid;
  xbar_word_t word;

  modport xbar(output valid, output word);
  modport outq(input valid, input word);
endinterface
