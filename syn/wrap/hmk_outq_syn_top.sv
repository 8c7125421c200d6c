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
    output logic         [   NUM_VCS-1:0]             credit_available,
    output logic         [           1:0]             credit_room,
    output logic                                      credit_dead,
    input  logic                                      credit_spend,
    input  logic         [      VC_W-1:0]             credit_spend_vc,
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
    output logic         [ESTIMATE_W-1:0]             estimate,
    output logic         [    HINT_W-1:0]             hint,
    output outq_events_t                              events
);

  localparam int unsigned PORT = 1;

  hmk_xbar_if in ();
  hmk_outcredit_if credit ();
  hmk_credit_if rx_credit ();
  hmk_mirror_if mirror ();
  hmk_txq_if tx ();
  hmk_cfg_if cfg ();

  assign in.valid         = in_valid;
  assign in.word          = in_word;
  assign in.coming        = in_coming;
  assign credit_available = credit.available;
  assign credit_room      = credit.room;
  assign credit_dead      = credit.dead;
  assign credit.spend     = credit_spend;
  assign credit.spend_vc  = credit_spend_vc;
  assign rx_credit.valid  = rx_credit_valid;
  assign rx_credit.vc     = rx_credit_vc;
  assign mirror.load      = mirror_load;
  assign mirror.count     = mirror_count;
  assign tx_valid         = tx.valid;
  assign tx_vc            = tx.vc;
  assign tx_flit          = tx.flit;
  assign tx_coming        = tx.coming;
  assign tx.ready         = tx_ready;
  assign cfg.cfg          = cfg_cfg;
  assign cfg.port_live    = cfg_port_live;

  hmk_outq #(
      .PORT(PORT)
  ) u_outq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in       (in),
      .credit   (credit),
      .rx_credit(rx_credit),
      .mirror   (mirror),
      .tx       (tx),
      .cfg      (cfg),
      .estimate (estimate),
      .hint     (hint),
      .events   (events)
  );

endmodule
