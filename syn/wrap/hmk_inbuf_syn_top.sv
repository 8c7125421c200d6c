// =============================================================================
// hmk_inbuf_syn_top.sv
// Flat-port synthesis top for hmk_inbuf
// =============================================================================

module hmk_inbuf_syn_top
  import hmk_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     in_valid,
    input  logic          [   VC_W-1:0]              in_vc,
    input  flit_t                                    in_flit,
    output logic                                     credit_valid,
    output logic          [   VC_W-1:0]              credit_vc,
    output logic          [NUM_VCS-1:0]              front_valid,
    output logic          [NUM_VCS-1:0]              front_next_valid,
    output flit_word_t    [NUM_VCS-1:0]              front_word,
    output logic          [NUM_VCS-1:0][INDEX_W-1:0] front_index,
    output logic          [NUM_VCS-1:0]              front_abort,
    input  logic                                     front_pop,
    input  logic          [   VC_W-1:0]              front_pop_vc,
    input  logic                                     front_discard,
    input  logic          [   VC_W-1:0]              front_discard_vc,
    input  logic                                     link_up,
    input  logic                                     restart,
    input  logic                                     restart_next,
    output logic                                     restart_req,
    output logic          [NUM_VCS-1:0][ HELD_W-1:0] held,
    output logic          [NUM_VCS-1:0]              timeout_busy,
    output logic          [NUM_VCS-1:0]              timeout_forward,
    input  logic          [NUM_VCS-1:0]              timeout_truncate,
    output inbuf_events_t                            events
);

  hmk_flit_if in ();
  hmk_credit_if credit ();
  hmk_front_if front ();
  hmk_port_ctrl_if ctrl ();
  hmk_timeout_if timeout ();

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
