// =============================================================================
// hmk_port_ctrl_if.sv
// Link state, restart and held counts of one link port
// =============================================================================

interface hmk_port_ctrl_if;
  import hmk_pkg::*;

  // Link to fault and buffer
  logic                                link_up;
  logic                                link_dead;
  logic                                link_retrain;

  // Fault to link and buffer: port restart in progress, and its value in
  // the next cycle
  logic                                restart;
  logic                                restart_next;

  // Fault to link: the link stayed down for the settle time, taken as a death
  logic                                settle_death;

  // Management to link: resolve the replay window with the peer's expected
  // number (LINK_REPLAY_UNKNOWN write)
  logic                                resolve_write;
  logic                                resolve_known;
  logic [       SEQ_W-1:0]             resolve_expected;
  logic [WINDOW_GEN_W-1:0]             resolve_generation;

  // Buffer to fault: pointer or free-list double error
  logic                                restart_req;

  // Buffer to link: flits held per VC, for INIT
  logic [     NUM_VCS-1:0][HELD_W-1:0] held;

  modport link(
      output link_up,
      output link_dead,
      output link_retrain,
      input restart,
      input restart_next,
      input settle_death,
      input resolve_write,
      input resolve_known,
      input resolve_expected,
      input resolve_generation,
      input held
  );
  modport buffer(input link_up, input restart, input restart_next, output restart_req, output held);
  modport fault(
      input link_up,
      input link_dead,
      input link_retrain,
      output restart,
      output restart_next,
      output settle_death,
      input restart_req,
      input held
  );
endinterface
