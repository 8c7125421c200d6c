// =============================================================================
// hmk_switch_lint.sv
// Lint and elaboration top for the switch core
// =============================================================================

module hmk_switch_lint
  import hmk_pkg::*;
(
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic         [NUM_PORTS-1:0][   NUM_VCS-1:0]              front_valid,
    input  logic         [NUM_PORTS-1:0][   NUM_VCS-1:0]              front_next_valid,
    input  flit_word_t   [NUM_PORTS-1:0][   NUM_VCS-1:0]              front_word,
    input  logic         [NUM_PORTS-1:0][   NUM_VCS-1:0][INDEX_W-1:0] front_index,
    input  logic         [NUM_PORTS-1:0][   NUM_VCS-1:0]              front_abort,
    output logic         [NUM_PORTS-1:0]                              pop,
    output logic         [NUM_PORTS-1:0][      VC_W-1:0]              pop_vc,
    input  logic         [NUM_PORTS-1:0][   NUM_VCS-1:0]              route_valid,
    input  logic         [NUM_PORTS-1:0][   NUM_VCS-1:0][ PORT_W-1:0] route_port,
    input  logic         [NUM_PORTS-1:0][   NUM_VCS-1:0][NUM_VCS-1:0] route_mask,
    input  rewrite_t     [NUM_PORTS-1:0][   NUM_VCS-1:0]              route_rewrite,
    output logic         [NUM_PORTS-1:0][   NUM_VCS-1:0]              route_ack,
    input  logic         [NUM_PORTS-1:0]                              rx_valid,
    input  logic         [NUM_PORTS-1:0][      VC_W-1:0]              rx_vc,
    input  logic         [NUM_PORTS-1:0]                              load,
    input  logic         [NUM_PORTS-1:0][   NUM_VCS-1:0][ HELD_W-1:0] load_count,
    output logic         [NUM_PORTS-1:0]                              tx_valid,
    output logic         [NUM_PORTS-1:0][      VC_W-1:0]              tx_vc,
    output flit_t        [NUM_PORTS-1:0]                              tx_flit,
    input  logic         [NUM_PORTS-1:0]                              tx_ready,
    input  cfg_t                                                      cfg_value,
    input  logic         [NUM_PORTS-1:0]                              port_live,
    input  logic         [NUM_PORTS-1:0]                              port_dead,
    output logic         [NUM_PORTS-1:0][ESTIMATE_W-1:0]              estimate,
    output logic         [NUM_PORTS-1:0][    HINT_W-1:0]              hint,
    output outq_events_t [NUM_PORTS-1:0]                              events,
    output logic                                                      spare
);

  hmk_front_if front[NUM_PORTS] ();
  hmk_route_if route[NUM_PORTS] ();
  hmk_outcredit_if credit[NUM_PORTS] ();
  hmk_xbar_if xbar[NUM_PORTS] ();
  hmk_credit_if rx_credit[NUM_PORTS] ();
  hmk_mirror_if mirror[NUM_PORTS] ();
  hmk_txq_if tx[NUM_PORTS] ();
  hmk_cfg_if settings ();

  assign settings.cfg       = cfg_value;
  assign settings.port_live = port_live;
  assign settings.port_dead = port_dead;

  // ---------------------------------------------------------------------------
  // Interface ends
  // ---------------------------------------------------------------------------

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign front[p].valid      = front_valid[p];
    assign front[p].next_valid = front_next_valid[p];
    assign front[p].word       = front_word[p];
    assign front[p].index      = front_index[p];
    assign front[p].abort      = front_abort[p];
    assign front[p].discard    = 1'b0;
    assign front[p].discard_vc = '0;
    assign pop[p]              = front[p].pop;
    assign pop_vc[p]           = front[p].pop_vc;

    assign route[p].valid      = route_valid[p];
    assign route[p].port       = route_port[p];
    assign route[p].vc_mask    = route_mask[p];
    assign route[p].rewrite    = route_rewrite[p];
    assign route_ack[p]        = route[p].ack;

    assign rx_credit[p].valid  = rx_valid[p];
    assign rx_credit[p].vc     = rx_vc[p];
    assign mirror[p].load      = load[p];
    assign mirror[p].count     = load_count[p];
    assign tx_valid[p]         = tx[p].valid;
    assign tx_vc[p]            = tx[p].vc;
    assign tx_flit[p]          = tx[p].flit;
    assign tx[p].ready         = tx_ready[p];
  end

  // Interface members that only other units read
  logic [NUM_PORTS-1:0] unread;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_unread
    assign unread[p] = ^{front[p].next_valid, front[p].discard, front[p].discard_vc,
                         credit[p].release_valid, credit[p].release_vc};
  end

  assign spare = ^{unread, settings.cfg};

  // ---------------------------------------------------------------------------
  // Switch core and output queues
  // ---------------------------------------------------------------------------

  hmk_switch u_switch (
      .clk   (clk),
      .rst_n (rst_n),
      .front (front),
      .route (route),
      .credit(credit),
      .out   (xbar),
      .cfg   (settings)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_outq
    hmk_outq #(
        .PORT(p)
    ) u_outq (
        .clk      (clk),
        .rst_n    (rst_n),
        .in       (xbar[p]),
        .credit   (credit[p]),
        .rx_credit(rx_credit[p]),
        .mirror   (mirror[p]),
        .tx       (tx[p]),
        .cfg      (settings),
        .estimate (estimate[p]),
        .hint     (hint[p]),
        .port_dead(1'b0),
        .events   (events[p])
    );
  end

endmodule
