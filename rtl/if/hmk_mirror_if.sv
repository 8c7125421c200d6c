// =============================================================================
// hmk_mirror_if.sv
// Credit mirror restart from the peer's INIT counts
// =============================================================================

interface hmk_mirror_if;
  import hmk_pkg::*;

  // Peer lost its state: restart the mirror with its held counts and drop
  // the rest of every packet left open on the output VCs
  logic                           load;
  logic [NUM_VCS-1:0][HELD_W-1:0] count;

  modport link(output load, output count);
  modport outq(input load, input count);
endinterface
