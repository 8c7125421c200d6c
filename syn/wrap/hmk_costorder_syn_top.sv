// =============================================================================
// hmk_costorder_syn_top.sv
// Flat-port synthesis top for hmk_costorder
// =============================================================================

module hmk_costorder_syn_top
  import hmk_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [NUM_PORTS-1:0][ESTIMATE_W-1:0] estimate,
    input  logic [NUM_PORTS-1:1][    HINT_W-1:0] hint,
    input  cfg_t                                 cfg_cfg,
    input  logic [NUM_PORTS-1:0]                 cfg_port_live,
    input  logic [NUM_PORTS-1:0]                 cfg_port_dead,
    input  logic [NUM_PORTS-1:0]                 cfg_vc0_closing,
    input  logic [NUM_PORTS-1:0]                 cfg_vc0_inflow_hold,
    output logic [NUM_PORTS-1:0][ NUM_PORTS-1:0] order,
    output logic [NUM_PORTS-1:0][    COST_W-1:0] cost
);

  hmk_cfg_if cfg ();

  logic [NUM_PORTS-1:0][HINT_W-1:0] port_hint;

  // The management port has no link, so the router ties its hint to zero
  assign port_hint           = {hint, HINT_W'(0)};

  // Configuration
  assign cfg.cfg             = cfg_cfg;
  assign cfg.port_live       = cfg_port_live;
  assign cfg.port_dead       = cfg_port_dead;
  assign cfg.vc0_closing     = cfg_vc0_closing;
  assign cfg.vc0_inflow_hold = cfg_vc0_inflow_hold;

  hmk_costorder u_costorder (
      .clk     (clk),
      .rst_n   (rst_n),
      .estimate(estimate),
      .hint    (port_hint),
      .cfg     (cfg),
      .order   (order),
      .cost    (cost)
  );

endmodule
