// =============================================================================
// hmk_switch_syn_top.sv
// Flat-port synthesis top for the hmk_switch core
// =============================================================================

module hmk_switch_syn_top
  import hmk_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]              front_valid,
    input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]              front_next_valid,
    input  flit_word_t [NUM_PORTS-1:0][NUM_VCS-1:0]              front_word,
    input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][INDEX_W-1:0] front_index,
    input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]              front_abort,
    input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]              front_empty,
    output logic       [NUM_PORTS-1:0]                           front_pop,
    output logic       [NUM_PORTS-1:0][   VC_W-1:0]              front_pop_vc,
    output logic       [NUM_PORTS-1:0][NUM_VCS-1:0]              front_granted,
    input  logic       [NUM_PORTS-1:0]                           front_discard,
    input  logic       [NUM_PORTS-1:0][   VC_W-1:0]              front_discard_vc,
    input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]              route_valid,
    input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][ PORT_W-1:0] route_port,
    input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_VCS-1:0] route_vc_mask,
    input  rewrite_t   [NUM_PORTS-1:0][NUM_VCS-1:0]              route_rewrite,
    output logic       [NUM_PORTS-1:0][NUM_VCS-1:0]              route_ack,
    input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]              credit_available,
    input  logic       [NUM_PORTS-1:0][        1:0]              credit_room,
    input  logic       [NUM_PORTS-1:0]                           credit_dead,
    output logic       [NUM_PORTS-1:0]                           credit_spend,
    output logic       [NUM_PORTS-1:0][   VC_W-1:0]              credit_spend_vc,
    output logic       [NUM_PORTS-1:0]                           credit_give_back,
    output logic       [NUM_PORTS-1:0][   VC_W-1:0]              credit_give_back_vc,
    output logic       [NUM_PORTS-1:0]                           out_valid,
    output xbar_word_t [NUM_PORTS-1:0]                           out_word,
    output logic       [NUM_PORTS-1:0]                           out_coming,
    output logic       [NUM_PORTS-1:0]                           out_paid,
    input  cfg_t                                                 cfg_cfg,
    input  logic       [NUM_PORTS-1:0]                           cfg_port_live,
    input  logic       [NUM_PORTS-1:0]                           cfg_port_dead,
    input  logic       [NUM_PORTS-1:0]                           cfg_vc0_closing,
    input  logic       [NUM_PORTS-1:0]                           cfg_vc0_inflow_hold,
    output logic       [NUM_PORTS-1:0]                           vc0_owned,
    output logic                                                 vote_corrected
);

  hmk_front_if front[NUM_PORTS] ();
  hmk_route_if route[NUM_PORTS] ();
  hmk_outcredit_if credit[NUM_PORTS] ();
  hmk_xbar_if out[NUM_PORTS] ();
  hmk_cfg_if cfg ();

  assign cfg.cfg             = cfg_cfg;
  assign cfg.port_live       = cfg_port_live;
  assign cfg.port_dead       = cfg_port_dead;
  assign cfg.vc0_closing     = cfg_vc0_closing;
  assign cfg.vc0_inflow_hold = cfg_vc0_inflow_hold;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port

    // Input port
    assign front[p].valid         = front_valid[p];
    assign front[p].next_valid    = front_next_valid[p];
    assign front[p].word          = front_word[p];
    assign front[p].index         = front_index[p];
    assign front[p].abort         = front_abort[p];
    assign front_pop[p]           = front[p].pop;
    assign front_pop_vc[p]        = front[p].pop_vc;
    assign front_granted[p]       = front[p].granted;
    assign route[p].valid         = route_valid[p];
    assign route[p].port          = route_port[p];
    assign route[p].vc_mask       = route_vc_mask[p];
    assign route[p].rewrite       = route_rewrite[p];
    assign route_ack[p]           = route[p].ack;

    // Output port
    assign credit[p].available    = credit_available[p];
    assign credit[p].room         = credit_room[p];
    assign credit[p].dead         = credit_dead[p];
    assign credit_spend[p]        = credit[p].spend;
    assign credit_spend_vc[p]     = credit[p].spend_vc;
    assign credit_give_back[p]    = credit[p].give_back;
    assign credit_give_back_vc[p] = credit[p].give_back_vc;
    assign out_valid[p]           = out[p].valid;
    assign out_word[p]            = out[p].word;
    assign out_coming[p]          = out[p].coming;
    assign out_paid[p]            = out[p].paid;

    // The switch never reads the buffer empty flags or the route drop. They
    // come from pins so that no member of the bundle is left without a
    // driver.
    assign front[p].empty         = front_empty[p];
    assign front[p].discard       = front_discard[p];
    assign front[p].discard_vc    = front_discard_vc[p];

  end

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

endmodule
