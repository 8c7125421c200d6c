// =============================================================================
// hmk_fault_syn_top.sv
// Flat-port synthesis top for hmk_fault
// =============================================================================

module hmk_fault_syn_top
  import hmk_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    output cfg_t                                             cfg_cfg,
    output logic [   NUM_PORTS-1:0]                          cfg_port_live,
    output logic [   NUM_PORTS-1:0]                          cfg_port_dead,
    output logic [   NUM_PORTS-1:0]                          cfg_vc0_closing,
    output logic [   NUM_PORTS-1:0]                          cfg_vc0_inflow_hold,
    input  logic [   NUM_PORTS-1:1]                          link_up,
    input  logic [   NUM_PORTS-1:1]                          link_dead,
    input  logic [   NUM_PORTS-1:1]                          link_retrain,
    input  logic [   NUM_PORTS-1:0]                          restart_req,
    input  logic [   NUM_PORTS-1:0][NUM_VCS-1:0][HELD_W-1:0] held,
    output logic [   NUM_PORTS-1:0]                          restart,
    output logic [   NUM_PORTS-1:0]                          restart_next,
    output logic [   NUM_PORTS-1:0]                          settle_death,
    input  logic [   NUM_PORTS-1:0]                          resolve_write,
    input  logic                                             resolve_known,
    input  logic [       SEQ_W-1:0]                          resolve_expected,
    input  logic [WINDOW_GEN_W-1:0]                          resolve_generation,
    input  logic [   NUM_PORTS-1:0][NUM_VCS-1:0]             timeout_busy,
    input  logic [   NUM_PORTS-1:0][NUM_VCS-1:0]             timeout_forward,
    input  logic [   NUM_PORTS-1:0][NUM_VCS-1:0]             timeout_hold,
    input  logic [   NUM_PORTS-1:0]                          timeout_vc0_claim,
    input  logic [   NUM_PORTS-1:0][ PORT_W-1:0]             timeout_vc0_claim_port,
    output logic [   NUM_PORTS-1:0][NUM_VCS-1:0]             timeout_truncate,
    input  logic                                             cfg_we,
    input  cfg_t                                             cfg_wmask,
    input  cfg_t                                             cfg_wdata,
    input  logic [   NUM_PORTS-1:0]                          port_restart,
    input  logic [   NUM_PORTS-1:0]                          port_reenable,
    input  logic                                             upset_corrected,
    input  logic [   NUM_PORTS-1:0]                          vc0_spend,
    input  logic [   NUM_PORTS-1:0]                          vc0_return,
    input  logic [   NUM_PORTS-1:1]                          vc0_load,
    input  logic [   NUM_PORTS-1:1][ HELD_W-1:0]             vc0_held,
    input  logic [   NUM_PORTS-1:0]                          vc0_release,
    input  logic [   NUM_PORTS-1:0]                          vc0_owned,
    input  logic [   NUM_PORTS-1:0][        2:0]             vc0_refund,
    input  logic [   NUM_PORTS-1:0]                          route_no_port,
    input  logic [   NUM_PORTS-1:0][        1:0]             dead_heads,
    output logic [   NUM_PORTS-1:0]                          no_port_event,
    output logic [   NUM_PORTS-1:0]                          port_masked,
    output logic [   NUM_PORTS-1:0]                          port_dead,
    output logic [   NUM_PORTS-1:0]                          port_up,
    output logic [   NUM_PORTS-1:0]                          port_restarting,
    output logic                                             vote_corrected
);

  hmk_cfg_if cfg ();
  hmk_port_ctrl_if port[NUM_PORTS] ();
  hmk_timeout_if timeout[NUM_PORTS] ();

  logic [NUM_PORTS-1:0]             port_vc0_load;
  logic [NUM_PORTS-1:0][HELD_W-1:0] port_vc0_held;

  assign cfg_cfg              = cfg.cfg;
  assign cfg_port_live        = cfg.port_live;
  assign cfg_port_dead        = cfg.port_dead;
  assign cfg_vc0_closing      = cfg.vc0_closing;
  assign cfg_vc0_inflow_hold  = cfg.vc0_inflow_hold;

  // ---------------------------------------------------------------------------
  // Management port
  // ---------------------------------------------------------------------------

  // Port 0 has no link and no credit mirror. The router ties these inputs,
  // and the same constants are tied here.
  assign port[0].link_up      = 1'b1;
  assign port[0].link_dead    = 1'b0;
  assign port[0].link_retrain = 1'b0;
  assign port_vc0_load[0]     = 1'b0;
  assign port_vc0_held[0]     = '0;

  // ---------------------------------------------------------------------------
  // Link ports
  // ---------------------------------------------------------------------------

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_link
    assign port[p].link_up      = link_up[p];
    assign port[p].link_dead    = link_dead[p];
    assign port[p].link_retrain = link_retrain[p];
    assign port_vc0_load[p]     = vc0_load[p];
    assign port_vc0_held[p]     = vc0_held[p];
  end

  // ---------------------------------------------------------------------------
  // Every port
  // ---------------------------------------------------------------------------

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port[p].restart_req        = restart_req[p];
    assign port[p].held               = held[p];
    assign restart[p]                 = port[p].restart;
    assign restart_next[p]            = port[p].restart_next;
    assign settle_death[p]            = port[p].settle_death;
    assign timeout[p].busy            = timeout_busy[p];
    assign timeout[p].forward         = timeout_forward[p];
    assign timeout[p].hold            = timeout_hold[p];
    assign timeout[p].vc0_claim       = timeout_vc0_claim[p];
    assign timeout[p].vc0_claim_port  = timeout_vc0_claim_port[p];
    assign timeout_truncate[p]        = timeout[p].truncate;

    // The fault unit never reads the window resolve. It comes from pins, one
    // value shared by all ports as in the router, so that no member of the
    // bundle is left without a driver.
    assign port[p].resolve_write      = resolve_write[p];
    assign port[p].resolve_known      = resolve_known;
    assign port[p].resolve_expected   = resolve_expected;
    assign port[p].resolve_generation = resolve_generation;
  end

  hmk_fault u_fault (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .port           (port),
      .timeout        (timeout),
      .cfg_we         (cfg_we),
      .cfg_wmask      (cfg_wmask),
      .cfg_wdata      (cfg_wdata),
      .port_restart   (port_restart),
      .port_reenable  (port_reenable),
      .upset_corrected(upset_corrected),
      .vc0_spend      (vc0_spend),
      .vc0_return     (vc0_return),
      .vc0_load       (port_vc0_load),
      .vc0_held       (port_vc0_held),
      .vc0_release    (vc0_release),
      .vc0_owned      (vc0_owned),
      .vc0_refund     (vc0_refund),
      .route_no_port  (route_no_port),
      .dead_heads     (dead_heads),
      .no_port_event  (no_port_event),
      .port_masked    (port_masked),
      .port_dead      (port_dead),
      .port_up        (port_up),
      .port_restarting(port_restarting),
      .vote_corrected (vote_corrected)
  );

endmodule
