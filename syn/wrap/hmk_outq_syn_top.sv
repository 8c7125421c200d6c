// =============================================================================
// hmk_outq_syn_top.sv
// Flat-port synthesis top for a link-port hmk_outq
// =============================================================================

module hmk_outq_syn_top
  import hmk_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      in_valid,
    input  xbar_word_t                                in_word,
    input  logic                                      in_coming,
    input  logic                                      in_paid,
    output logic         [   NUM_VCS-1:0]             credit_available,
    output logic         [           1:0]             credit_room,
    output logic                                      credit_dead,
    input  logic                                      credit_spend,
    input  logic         [      VC_W-1:0]             credit_spend_vc,
`ifdef HMK_LARGE
    input  logic                                      credit_give_back,
    input  logic         [      VC_W-1:0]             credit_give_back_vc,
`endif
    input  logic                                      rx_credit_valid,
    input  logic         [      VC_W-1:0]             rx_credit_vc,
    input  logic                                      mirror_load,
    input  logic         [   NUM_VCS-1:0][HELD_W-1:0] mirror_count,
    output logic                                      tx_valid,
    output logic         [      VC_W-1:0]             tx_vc,
    output flit_t                                     tx_flit,
    output logic                                      tx_coming,
    input  logic                                      tx_ready,
    input  cfg_t                                      cfg_cfg,
    input  logic         [ NUM_PORTS-1:0]             cfg_port_live,
    input  logic         [ NUM_PORTS-1:0]             cfg_port_dead,
    input  logic         [ NUM_PORTS-1:0]             cfg_vc0_closing,
    input  logic         [ NUM_PORTS-1:0]             cfg_vc0_inflow_hold,
    output logic         [ESTIMATE_W-1:0]             estimate,
    output logic         [    HINT_W-1:0]             hint,
    input  logic                                      port_dead,
    output outq_events_t                              events,
    output logic         [           1:0]             dead_heads,
    output logic         [           2:0]             control_refund,
    output logic                                      vote_corrected
);

  // Port 1 stands for every link port. Port 0 is the management port, whose
  // queue has its own credit sizes and is never taken as dead.
  localparam int unsigned PORT = 1;

  hmk_xbar_if in ();
  hmk_outcredit_if credit ();
  hmk_credit_if rx_credit ();
  hmk_mirror_if mirror ();
  hmk_txq_if tx ();
  hmk_cfg_if cfg ();

  assign in.valid            = in_valid;
  assign in.word             = in_word;
  assign in.coming           = in_coming;
  assign in.paid             = in_paid;
  assign credit_available    = credit.available;
  assign credit_room         = credit.room;
  assign credit_dead         = credit.dead;
  assign credit.spend        = credit_spend;
  assign credit.spend_vc     = credit_spend_vc;
  assign rx_credit.valid     = rx_credit_valid;
  assign rx_credit.vc        = rx_credit_vc;
  assign mirror.load         = mirror_load;
  assign mirror.count        = mirror_count;
  assign tx_valid            = tx.valid;
  assign tx_vc               = tx.vc;
  assign tx_flit             = tx.flit;
  assign tx_coming           = tx.coming;
  assign tx.ready            = tx_ready;
  assign cfg.cfg             = cfg_cfg;
  assign cfg.port_live       = cfg_port_live;
  assign cfg.port_dead       = cfg_port_dead;
  assign cfg.vc0_closing     = cfg_vc0_closing;
  assign cfg.vc0_inflow_hold = cfg_vc0_inflow_hold;

  // The 8-port switch gives no credit back and ties the pair low
`ifdef HMK_LARGE
  assign credit.give_back    = credit_give_back;
  assign credit.give_back_vc = credit_give_back_vc;
`else
  assign credit.give_back    = 1'b0;
  assign credit.give_back_vc = '0;
`endif

  hmk_outq #(
      .PORT      (PORT),
      .LANE_DEPTH(OUTQ_LANE_DEPTH),
      .IN_FLIGHT (OUTQ_IN_FLIGHT)
  ) u_outq (
      .clk           (clk),
      .rst_n         (rst_n),
      .in            (in),
      .credit        (credit),
      .rx_credit     (rx_credit),
      .mirror        (mirror),
      .tx            (tx),
      .cfg           (cfg),
      .estimate      (estimate),
      .hint          (hint),
      .port_dead     (port_dead),
      .events        (events),
      .dead_heads    (dead_heads),
      .control_refund(control_refund),
      .vote_corrected(vote_corrected)
  );

endmodule
