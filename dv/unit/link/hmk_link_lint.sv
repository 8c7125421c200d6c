// =============================================================================
// hmk_link_lint.sv
// Lint and elaboration top for the link
// =============================================================================

module hmk_link_lint
  import hmk_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   rst_next_n,
    input  logic                                   rx_valid,
    input  link_word_t                             rx_word,
    output logic                                   tx_valid,
    output link_word_t                             tx_word,
    output logic                                   flit_valid,
    output logic         [   VC_W-1:0]             flit_vc,
    output flit_t                                  flit,
    input  logic                                   return_valid,
    input  logic         [   VC_W-1:0]             return_vc,
    output logic                                   credit_valid,
    output logic         [   VC_W-1:0]             credit_vc,
    output logic                                   mirror_load,
    output logic         [NUM_VCS-1:0][HELD_W-1:0] mirror_count,
    input  logic                                   txq_valid,
    input  logic                                   txq_coming,
    input  logic         [   VC_W-1:0]             txq_vc,
    input  flit_t                                  txq_flit,
    output logic                                   txq_ready,
    input  logic                                   restart,
    input  logic                                   restart_next,
    input  logic                                   settle_death,
    input  logic                                   resolve_write,
    input  logic                                   resolve_known,
    input  logic         [  SEQ_W-1:0]             resolve_expected,
    input  logic         [WINDOW_GEN_W-1:0]        resolve_generation,
    input  logic         [NUM_VCS-1:0][HELD_W-1:0] held,
    input  logic                                   restart_req_in,
    output logic                                   restart_req,
    output logic                                   link_up,
    output logic                                   link_dead,
    output logic                                   link_retrain,
    input  logic         [        7:0]             heartbeat_period,
    input  logic         [ HINT_W-1:0]             hint_tx,
    output logic         [ HINT_W-1:0]             hint_rx,
    output link_events_t                           events,
    output logic         [  SEQ_W-1:0]             replay_unknown,
    output logic         [  SEQ_W-1:0]             rx_expected_number,
    output logic                                   rx_kept,
    output logic         [WINDOW_GEN_W-1:0]        window_generation,
    output logic                                   vote_corrected
);

  hmk_flit_if rx_flit ();
  hmk_credit_if return_credit ();
  hmk_credit_if rx_credit ();
  hmk_mirror_if mirror ();
  hmk_txq_if tx_flit ();
  hmk_port_ctrl_if ctrl ();

  assign flit_valid          = rx_flit.valid;
  assign flit_vc             = rx_flit.vc;
  assign flit                = rx_flit.flit;
  assign return_credit.valid = return_valid;
  assign return_credit.vc    = return_vc;
  assign credit_valid        = rx_credit.valid;
  assign credit_vc           = rx_credit.vc;
  assign mirror_load         = mirror.load;
  assign mirror_count        = mirror.count;
  assign tx_flit.valid       = txq_valid;
  assign tx_flit.coming      = txq_coming;
  assign tx_flit.vc          = txq_vc;
  assign tx_flit.flit        = txq_flit;
  assign txq_ready           = tx_flit.ready;
  assign ctrl.restart        = restart;
  assign ctrl.restart_next   = restart_next;
  assign ctrl.settle_death   = settle_death;
  assign ctrl.resolve_write  = resolve_write;
  assign ctrl.resolve_known  = resolve_known;
  assign ctrl.resolve_expected = resolve_expected;
  assign ctrl.resolve_generation = resolve_generation;
  assign ctrl.held           = held;
  assign ctrl.restart_req    = restart_req_in;
  assign restart_req         = ctrl.restart_req;
  assign link_up             = ctrl.link_up;
  assign link_dead           = ctrl.link_dead;
  assign link_retrain        = ctrl.link_retrain;

  hmk_link u_link (
      .clk             (clk),
      .rst_n           (rst_n),
      .rst_next_n      (rst_next_n),
      .rx_valid        (rx_valid),
      .rx_word         (rx_word),
      .tx_valid        (tx_valid),
      .tx_word         (tx_word),
      .rx_flit         (rx_flit),
      .return_credit   (return_credit),
      .rx_credit       (rx_credit),
      .mirror          (mirror),
      .tx_flit         (tx_flit),
      .ctrl            (ctrl),
      .heartbeat_period(heartbeat_period),
      .hint_tx         (hint_tx),
      .hint_rx         (hint_rx),
      .events          (events),
      .replay_unknown  (replay_unknown),
      .rx_expected_number(rx_expected_number),
      .rx_kept         (rx_kept),
      .window_generation(window_generation),
      .vote_corrected  (vote_corrected)
  );

endmodule
