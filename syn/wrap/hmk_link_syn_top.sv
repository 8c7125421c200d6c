// =============================================================================
// hmk_link_syn_top.sv
// Flat-port synthesis top for hmk_link
// =============================================================================

module hmk_link_syn_top
  import hmk_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        rst_next_n,
    input  logic                                        rx_valid,
    input  link_word_t                                  rx_word,
    output logic                                        tx_valid,
    output link_word_t                                  tx_word,
    output logic                                        rx_flit_valid,
    output logic                                        rx_flit_unchecked,
    output logic         [        VC_W-1:0]             rx_flit_vc,
    output flit_t                                       rx_flit_flit,
    input  logic                                        return_credit_valid,
    input  logic         [        VC_W-1:0]             return_credit_vc,
    output logic                                        rx_credit_valid,
    output logic         [        VC_W-1:0]             rx_credit_vc,
    output logic                                        mirror_load,
    output logic         [     NUM_VCS-1:0][HELD_W-1:0] mirror_count,
    input  logic                                        tx_flit_valid,
    input  logic                                        tx_flit_coming,
    input  logic         [        VC_W-1:0]             tx_flit_vc,
    input  flit_t                                       tx_flit_flit,
    output logic                                        tx_flit_ready,
    output logic                                        link_up,
    output logic                                        link_dead,
    output logic                                        link_retrain,
    input  logic                                        restart,
    input  logic                                        restart_next,
    input  logic                                        settle_death,
    input  logic                                        resolve_write,
    input  logic                                        resolve_known,
    input  logic         [       SEQ_W-1:0]             resolve_expected,
    input  logic         [WINDOW_GEN_W-1:0]             resolve_generation,
    input  logic                                        restart_req,
    input  logic         [     NUM_VCS-1:0][HELD_W-1:0] held,
    input  logic         [             7:0]             heartbeat_period,
    input  logic         [      HINT_W-1:0]             hint_tx,
    output logic         [      HINT_W-1:0]             hint_rx,
    output link_events_t                                events,
    output logic         [       SEQ_W-1:0]             replay_unknown,
    output logic         [       SEQ_W-1:0]             rx_expected_number,
    output logic                                        rx_kept,
    output logic         [WINDOW_GEN_W-1:0]             window_generation,
    output logic                                        vote_corrected
);

  hmk_flit_if rx_flit ();
  hmk_credit_if return_credit ();
  hmk_credit_if rx_credit ();
  hmk_mirror_if mirror ();
  hmk_txq_if tx_flit ();
  hmk_port_ctrl_if ctrl ();

  // ---------------------------------------------------------------------------
  // Link modports
  // ---------------------------------------------------------------------------

  assign rx_flit_valid           = rx_flit.valid;
  assign rx_flit_unchecked       = rx_flit.unchecked;
  assign rx_flit_vc              = rx_flit.vc;
  assign rx_flit_flit            = rx_flit.flit;
  assign return_credit.valid     = return_credit_valid;
  assign return_credit.vc        = return_credit_vc;
  assign rx_credit_valid         = rx_credit.valid;
  assign rx_credit_vc            = rx_credit.vc;
  assign mirror_load             = mirror.load;
  assign mirror_count            = mirror.count;
  assign tx_flit.valid           = tx_flit_valid;
  assign tx_flit.coming          = tx_flit_coming;
  assign tx_flit.vc              = tx_flit_vc;
  assign tx_flit.flit            = tx_flit_flit;
  assign tx_flit_ready           = tx_flit.ready;
  assign link_up                 = ctrl.link_up;
  assign link_dead               = ctrl.link_dead;
  assign link_retrain            = ctrl.link_retrain;
  assign ctrl.restart            = restart;
  assign ctrl.restart_next       = restart_next;
  assign ctrl.settle_death       = settle_death;
  assign ctrl.resolve_write      = resolve_write;
  assign ctrl.resolve_known      = resolve_known;
  assign ctrl.resolve_expected   = resolve_expected;
  assign ctrl.resolve_generation = resolve_generation;
  assign ctrl.held               = held;

  // The link never reads the buffer flush request. It comes from a pin so
  // that no member of the bundle is left without a driver.
  assign ctrl.restart_req        = restart_req;

  hmk_link u_link (
      .clk               (clk),
      .rst_n             (rst_n),
      .rst_next_n        (rst_next_n),
      .rx_valid          (rx_valid),
      .rx_word           (rx_word),
      .tx_valid          (tx_valid),
      .tx_word           (tx_word),
      .rx_flit           (rx_flit),
      .return_credit     (return_credit),
      .rx_credit         (rx_credit),
      .mirror            (mirror),
      .tx_flit           (tx_flit),
      .ctrl              (ctrl),
      .heartbeat_period  (heartbeat_period),
      .hint_tx           (hint_tx),
      .hint_rx           (hint_rx),
      .events            (events),
      .replay_unknown    (replay_unknown),
      .rx_expected_number(rx_expected_number),
      .rx_kept           (rx_kept),
      .window_generation (window_generation),
      .vote_corrected    (vote_corrected)
  );

endmodule
