// =============================================================================
// hmk_front_if.sv
// Staging registers of one input port, per VC
// =============================================================================

interface hmk_front_if;
  import hmk_pkg::*;

  // Staging heads; valid only with a zero syndrome
  logic       [NUM_VCS-1:0]              valid;
  logic       [NUM_VCS-1:0]              next_valid;
  flit_word_t [NUM_VCS-1:0]              word;
  logic       [NUM_VCS-1:0][INDEX_W-1:0] index;

  // No flit is held, staged or landing, so an arriving head goes straight
  // to the front
  logic       [NUM_VCS-1:0]              empty;

  // Switch grant, one flit per cycle
  logic                                  pop;
  logic       [   VC_W-1:0]              pop_vc;

  // The packet at the front holds its output VC, so pops are near. Only the
  // large-build switch drives it high.
  logic       [NUM_VCS-1:0]              granted;

  // Route drops the packet whose head is at the front
  logic                                  discard;
  logic       [   VC_W-1:0]              discard_vc;

  // Packet at the front was removed before its head left; allocators drop
  // any route or VC allocation held for it
  logic       [NUM_VCS-1:0]              abort;

  modport buffer(
      output valid,
      output next_valid,
      output word,
      output index,
      output abort,
      output empty,
      input pop,
      input pop_vc,
      input granted,
      input discard,
      input discard_vc
  );
  modport switch_side(
      input valid,
      input next_valid,
      input word,
      input index,
      input abort,
      output pop,
      output pop_vc,
      output granted
  );
  modport route_side(
      input valid,
      input word,
      input abort,
      input empty,
      input pop,
      input pop_vc,
      output discard,
      output discard_vc
  );
  modport monitor(
      input valid,
      input next_valid,
      input word,
      input index,
      input abort,
      input empty,
      input pop,
      input pop_vc,
      input granted,
      input discard,
      input discard_vc
  );
endinterface
