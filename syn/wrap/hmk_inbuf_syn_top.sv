// =============================================================================
// hmk_inbuf_syn_top.sv
// Flat-port synthesis top for hmk_inbuf
// =============================================================================

module hmk_inbuf_syn_top
  import hmk_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          in_valid,
    input  logic                                          in_unchecked,
    input  logic          [        VC_W-1:0]              in_vc,
    input  flit_t                                         in_flit,
    output logic                                          credit_valid,
    output logic          [        VC_W-1:0]              credit_vc,
    output logic          [     NUM_VCS-1:0]              front_valid,
    output logic          [     NUM_VCS-1:0]              front_next_valid,
    output flit_word_t    [     NUM_VCS-1:0]              front_word,
    output logic          [     NUM_VCS-1:0][INDEX_W-1:0] front_index,
    output logic          [     NUM_VCS-1:0]              front_abort,
    output logic          [     NUM_VCS-1:0]              front_empty,
    input  logic                                          front_pop,
    input  logic          [        VC_W-1:0]              front_pop_vc,
`ifdef HMK_LARGE
    input  logic          [     NUM_VCS-1:0]              front_granted,
`endif
    input  logic                                          front_discard,
    input  logic          [        VC_W-1:0]              front_discard_vc,
    input  logic                                          link_up,
    input  logic                                          link_dead,
    input  logic                                          link_retrain,
    input  logic                                          restart,
    input  logic                                          restart_next,
    input  logic                                          settle_death,
    input  logic                                          resolve_write,
    input  logic                                          resolve_known,
    input  logic          [       SEQ_W-1:0]              resolve_expected,
    input  logic          [WINDOW_GEN_W-1:0]              resolve_generation,
    output logic                                          restart_req,
    output logic          [     NUM_VCS-1:0][ HELD_W-1:0] held,
    output logic          [     NUM_VCS-1:0]              timeout_busy,
    output logic          [     NUM_VCS-1:0]              timeout_forward,
    input  logic          [     NUM_VCS-1:0]              timeout_hold,
    input  logic                                          timeout_vc0_claim,
    input  logic          [      PORT_W-1:0]              timeout_vc0_claim_port,
    input  logic          [     NUM_VCS-1:0]              timeout_truncate,
    output inbuf_events_t                                 events
);

  hmk_flit_if in ();
  hmk_credit_if credit ();
  hmk_front_if front ();
  hmk_port_ctrl_if ctrl ();
  hmk_timeout_if timeout ();

  // ---------------------------------------------------------------------------
  // Buffer modport
  // ---------------------------------------------------------------------------

  assign in.valid          = in_valid;
  assign in.vc             = in_vc;
  assign in.flit           = in_flit;
  assign credit_valid      = credit.valid;
  assign credit_vc         = credit.vc;
  assign front_valid       = front.valid;
  assign front_next_valid  = front.next_valid;
  assign front_word        = front.word;
  assign front_index       = front.index;
  assign front_abort       = front.abort;
  assign front_empty       = front.empty;
  assign front.pop         = front_pop;
  assign front.pop_vc      = front_pop_vc;
  assign front.discard     = front_discard;
  assign front.discard_vc  = front_discard_vc;
  assign ctrl.link_up      = link_up;
  assign ctrl.restart      = restart;
  assign ctrl.restart_next = restart_next;
  assign restart_req       = ctrl.restart_req;
  assign held              = ctrl.held;
  assign timeout_busy      = timeout.busy;
  assign timeout_forward   = timeout.forward;
  assign timeout.truncate  = timeout_truncate;

  // The 8-port switch ties granted low, so the small build does the same
`ifdef HMK_LARGE
  assign front.granted = front_granted;
`else
  assign front.granted = '0;
`endif

  // ---------------------------------------------------------------------------
  // Members outside the buffer modport
  // ---------------------------------------------------------------------------

  // The buffer never reads these. They come from pins so that no member of
  // the bundles is left without a driver.
  assign in.unchecked            = in_unchecked;
  assign ctrl.link_dead          = link_dead;
  assign ctrl.link_retrain       = link_retrain;
  assign ctrl.settle_death       = settle_death;
  assign ctrl.resolve_write      = resolve_write;
  assign ctrl.resolve_known      = resolve_known;
  assign ctrl.resolve_expected   = resolve_expected;
  assign ctrl.resolve_generation = resolve_generation;
  assign timeout.hold            = timeout_hold;
  assign timeout.vc0_claim       = timeout_vc0_claim;
  assign timeout.vc0_claim_port  = timeout_vc0_claim_port;

  hmk_inbuf u_inbuf (
      .clk    (clk),
      .rst_n  (rst_n),
      .in     (in),
      .credit (credit),
      .front  (front),
      .ctrl   (ctrl),
      .timeout(timeout),
      .events (events)
  );

endmodule
