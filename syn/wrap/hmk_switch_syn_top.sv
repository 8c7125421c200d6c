// =============================================================================
// hmk_switch_syn_top.sv
// Flat-port synthesis top for hmk_switch and its output queues
// =============================================================================

module hmk_switch_syn_top
  import hmk_pkg::*;
(
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic         [NUM_PORTS-1:0][   NUM_VCS-1:0]              front_valid,
    input  logic         [NUM_PORTS-1:0][   NUM_VCS-1:0]              front_next_valid,
    input  flit_word_t   [NUM_PORTS-1:0][   NUM_VCS-1:0]              front_word,
    input  logic         [NUM_PORTS-1:0][   NUM_VCS-1:0][INDEX_W-1:0] front_index,
    input  logic         [NUM_PORTS-1:0][   NUM_VCS-1:0]              front_abort,
    output logic         [NUM_PORTS-1:0]                              front_pop,
    output logic         [NUM_PORTS-1:0][      VC_W-1:0]              front_pop_vc,
    input  logic         [NUM_PORTS-1:0][   NUM_VCS-1:0]              route_valid,
    input  logic         [NUM_PORTS-1:0][   NUM_VCS-1:0][ PORT_W-1:0] route_port,
    input  logic         [NUM_PORTS-1:0][   NUM_VCS-1:0][NUM_VCS-1:0] route_vc_mask,
    input  rewrite_t     [NUM_PORTS-1:0][   NUM_VCS-1:0]              route_rewrite,
    output logic         [NUM_PORTS-1:0][   NUM_VCS-1:0]              route_ack,
    input  logic         [NUM_PORTS-1:0]                              rx_credit_valid,
    input  logic         [NUM_PORTS-1:0][      VC_W-1:0]              rx_credit_vc,
    input  logic         [NUM_PORTS-1:0]                              mirror_load,
    input  logic         [NUM_PORTS-1:0][   NUM_VCS-1:0][ HELD_W-1:0] mirror_count,
    output logic         [NUM_PORTS-1:0]                              tx_valid,
    output logic         [NUM_PORTS-1:0][      VC_W-1:0]              tx_vc,
    output flit_t        [NUM_PORTS-1:0]                              tx_flit,
    output logic         [NUM_PORTS-1:0]                              tx_coming,
    input  logic         [NUM_PORTS-1:0]                              tx_ready,
    input  cfg_t                                                      cfg_cfg,
    input  logic         [NUM_PORTS-1:0]                              cfg_port_live,
    input  logic         [NUM_PORTS-1:0]                              cfg_port_dead,
    input  logic         [NUM_PORTS-1:0]                              cfg_vc0_closing,
    input  logic         [NUM_PORTS-1:0]                              cfg_vc0_inflow_hold,
    output logic         [NUM_PORTS-1:0]                              vc0_owned,
    output logic                                                      vote_corrected,
    output logic         [NUM_PORTS-1:0][ESTIMATE_W-1:0]              estimate,
    output logic         [NUM_PORTS-1:0][    HINT_W-1:0]              hint,
    output outq_events_t [NUM_PORTS-1:0]                              events
);

  hmk_front_if front[NUM_PORTS] ();
  hmk_route_if route[NUM_PORTS] ();
  hmk_outcredit_if credit[NUM_PORTS] ();
  hmk_xbar_if out[NUM_PORTS] ();
  hmk_credit_if rx_credit[NUM_PORTS] ();
  hmk_mirror_if mirror[NUM_PORTS] ();
  hmk_txq_if tx[NUM_PORTS] ();
  hmk_cfg_if cfg ();

  assign cfg.cfg             = cfg_cfg;
  assign cfg.port_live       = cfg_port_live;
  assign cfg.port_dead       = cfg_port_dead;
  assign cfg.vc0_closing     = cfg_vc0_closing;
  assign cfg.vc0_inflow_hold = cfg_vc0_inflow_hold;

  hmk_switch u_switch (
      .clk           (clk),
      .rst_n         (rst_n),
      .front         (front),
      .route         (route),
      .credit        (credit),
      .out           (out),
      .cfg           (cfg),
      .vc0_owned     (vc0_owned),
      .vote_corrected(vote_corrected)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port

    // Port signals
    assign front[p].valid      = front_valid[p];
    assign front[p].next_valid = front_next_valid[p];
    assign front[p].word       = front_word[p];
    assign front[p].index      = front_index[p];
    assign front[p].abort      = front_abort[p];
    assign front_pop[p]        = front[p].pop;
    assign front_pop_vc[p]     = front[p].pop_vc;
    assign route[p].valid      = route_valid[p];
    assign route[p].port       = route_port[p];
    assign route[p].vc_mask    = route_vc_mask[p];
    assign route[p].rewrite    = route_rewrite[p];
    assign route_ack[p]        = route[p].ack;
    assign rx_credit[p].valid  = rx_credit_valid[p];
    assign rx_credit[p].vc     = rx_credit_vc[p];
    assign mirror[p].load      = mirror_load[p];
    assign mirror[p].count     = mirror_count[p];
    assign tx_valid[p]         = tx[p].valid;
    assign tx_vc[p]            = tx[p].vc;
    assign tx_flit[p]          = tx[p].flit;
    assign tx_coming[p]        = tx[p].coming;
    assign tx[p].ready         = tx_ready[p];

    // Output queue
    hmk_outq #(
        .PORT(p)
    ) u_outq (
        .clk      (clk),
        .rst_n    (rst_n),
        .in       (out[p]),
        .credit   (credit[p]),
        .rx_credit(rx_credit[p]),
        .mirror   (mirror[p]),
        .tx       (tx[p]),
        .cfg      (cfg),
        .estimate (estimate[p]),
        .hint     (hint[p]),
        .events   (events[p])
    );

  end

endmodule
