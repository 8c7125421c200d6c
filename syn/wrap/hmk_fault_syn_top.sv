// =============================================================================
// hmk_fault_syn_top.sv
// Flat-port synthesis top for hmk_fault
// =============================================================================

module hmk_fault_syn_top
  import hmk_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    output cfg_t                              cfg_cfg,
    output logic [NUM_PORTS-1:0]              cfg_port_live,
    output logic [NUM_PORTS-1:0]              cfg_vc0_closing,
    input  logic [NUM_PORTS-1:0]              link_up,
    input  logic [NUM_PORTS-1:0]              link_dead,
    input  logic [NUM_PORTS-1:0]              link_retrain,
    input  logic [NUM_PORTS-1:0]              restart_req,
    output logic [NUM_PORTS-1:0]              restart,
    output logic [NUM_PORTS-1:0]              restart_next,
    input  logic [NUM_PORTS-1:0][NUM_VCS-1:0] timeout_busy,
    input  logic [NUM_PORTS-1:0][NUM_VCS-1:0] timeout_forward,
    input  logic [NUM_PORTS-1:0][NUM_VCS-1:0] timeout_hold,
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0] timeout_truncate,
    input  logic                              cfg_we,
    input  cfg_t                              cfg_wmask,
    input  cfg_t                              cfg_wdata,
    input  logic [NUM_PORTS-1:0]              port_restart,
    input  logic [NUM_PORTS-1:0]              port_reenable,
    input  logic                              upset_corrected,
    input  logic [NUM_PORTS-1:0]              vc0_spend,
    input  logic [NUM_PORTS-1:0]              vc0_return,
    input  logic [NUM_PORTS-1:0]              vc0_load,
    input  logic [NUM_PORTS-1:0][ HELD_W-1:0] vc0_held,
    output logic [NUM_PORTS-1:0]              port_masked,
    output logic [NUM_PORTS-1:0]              port_dead,
    output logic [NUM_PORTS-1:0]              port_up,
    output logic [NUM_PORTS-1:0]              port_restarting,
    output logic                              vote_corrected
);

  hmk_cfg_if cfg ();
  hmk_port_ctrl_if port[NUM_PORTS] ();
  hmk_timeout_if timeout[NUM_PORTS] ();

  assign cfg_cfg         = cfg.cfg;
  assign cfg_port_live   = cfg.port_live;
  assign cfg_vc0_closing = cfg.vc0_closing;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port[p].link_up      = link_up[p];
    assign port[p].link_dead    = link_dead[p];
    assign port[p].link_retrain = link_retrain[p];
    assign port[p].restart_req  = restart_req[p];
    assign restart[p]           = port[p].restart;
    assign restart_next[p]      = port[p].restart_next;
    assign timeout[p].busy      = timeout_busy[p];
    assign timeout[p].forward   = timeout_forward[p];
    assign timeout[p].hold      = timeout_hold[p];
    assign timeout_truncate[p]  = timeout[p].truncate;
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
      .vc0_load       (vc0_load),
      .vc0_held       (vc0_held),
      .port_masked    (port_masked),
      .port_dead      (port_dead),
      .port_up        (port_up),
      .port_restarting(port_restarting),
      .vote_corrected (vote_corrected)
  );

endmodule
