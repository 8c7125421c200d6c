// =============================================================================
// hmk_outcredit_if.sv
// Output credit state to the switch allocator
// =============================================================================

interface hmk_outcredit_if;
  import hmk_pkg::*;

  // A flit of VC v may be granted this cycle, registered a cycle ahead
  logic [NUM_VCS-1:0] available;

  // Staging room in the VC0 lane and in the bulk FIFO. Only the large-build
  // column stage reads it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [        1:0] room;
  /* verilator lint_on UNUSEDSIGNAL */

  // Port is dead: error end marks pass without a credit
  logic               dead;

  // Grant spends one credit in the same cycle
  logic               spend;
  logic [   VC_W-1:0] spend_vc;

  // A drawn credit that was never used comes back. Only the large-build
  // credit assigner gives credits back.
  logic               give_back;
  logic [   VC_W-1:0] give_back_vc;

  modport outq(
      output available,
      output room,
      output dead,
      input spend,
      input spend_vc,
      input give_back,
      input give_back_vc
  );
  modport alloc(
      input available,
      input room,
      input dead,
      output spend,
      output spend_vc,
      output give_back,
      output give_back_vc
  );
endinterface
