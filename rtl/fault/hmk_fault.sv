// =============================================================================
// hmk_fault.sv
// Voted configuration, link state, port mask and restart
// =============================================================================

module hmk_fault (
    input logic clk,
    input logic rst_n,
    hmk_cfg_if.fault cfg,
    hmk_port_ctrl_if.fault port[hmk_pkg::NUM_PORTS],
    hmk_timeout_if.fault timeout[hmk_pkg::NUM_PORTS],
    input logic cfg_we,
    input hmk_pkg::cfg_t cfg_wmask,
    input hmk_pkg::cfg_t cfg_wdata,
    input logic [hmk_pkg::NUM_PORTS-1:0] port_restart,
    input logic [hmk_pkg::NUM_PORTS-1:0] port_reenable,
    input logic upset_corrected,
    input logic [hmk_pkg::NUM_PORTS-1:0] vc0_spend,
    input logic [hmk_pkg::NUM_PORTS-1:0] vc0_return,
    input logic [hmk_pkg::NUM_PORTS-1:0] vc0_load,
    input logic [hmk_pkg::NUM_PORTS-1:0][hmk_pkg::HELD_W-1:0] vc0_held,
    output logic [hmk_pkg::NUM_PORTS-1:0] port_masked,
    output logic [hmk_pkg::NUM_PORTS-1:0] port_dead,
    output logic [hmk_pkg::NUM_PORTS-1:0] port_up,
    output logic [hmk_pkg::NUM_PORTS-1:0] port_restarting,
    output logic vote_corrected
);

  import hmk_pkg::*;

  localparam int unsigned CFG_W = $bits(cfg_t);
  localparam int unsigned RESTART_CYCLES = 16;
  localparam int unsigned RESTART_W = $clog2(RESTART_CYCLES + 1);
  localparam int unsigned QUIET_CYCLES = 8;
  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);

  typedef struct packed {
    logic                 masked;
    logic                 dead;
    logic [RESTART_W-1:0] restart_count;
  } link_state_t;

  localparam int unsigned STATE_W = $bits(link_state_t);

  function automatic cfg_t reset_config();
    cfg_t value;
    value             = '0;
    value.port_enable = '1;
    value.edge_port   = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      value.link_group[p] = PORT_W'(p);
    end
    value.packet_timeout   = DEFAULT_PACKET_TIMEOUT;
    value.heartbeat_period = DEFAULT_HEARTBEAT_PERIOD;
    value.escape_wait      = DEFAULT_ESCAPE_WAIT;
    value.cost_shift       = DEFAULT_COST_SHIFT;
    value.nonminimal_bias  = DEFAULT_NONMINIMAL_BIAS;
    value.scrub_interval   = DEFAULT_SCRUB_INTERVAL;
    value.maint_wait       = DEFAULT_MAINT_WAIT;
    value.active_epoch     = 1'b0;
    value.vc0_hold         = 1'b0;
    return value;
  endfunction

  localparam cfg_t CFG_RESET = reset_config();

  cfg_t                 config_q;
  cfg_t                 config_d;
  logic                 config_mismatch;
  logic [NUM_PORTS-1:0] state_mismatch;
  logic [NUM_PORTS-1:0] link_up;
  logic [NUM_PORTS-1:0] link_dead;
  logic                 unused_port_zero;
  logic [NUM_PORTS-1:0] unused_retrain;
  logic [NUM_PORTS-1:0] live_d;
  logic [NUM_PORTS-1:0] live_q;
  logic                 corrected_q;
  logic [NUM_PORTS-1:0] reopen;
  logic                 vc0_mismatch;
  logic                 live_mismatch;
  logic                 timeout_mismatch;

  // ---------------------------------------------------------------------------
  // Configuration register file
  // ---------------------------------------------------------------------------

  assign config_d = (cfg_wdata & cfg_wmask) | (config_q & ~cfg_wmask);

  hmk_tmr_reg #(
      .WIDTH      (CFG_W),
      .RESET_VALUE(CFG_RESET)
  ) u_config (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (cfg_we),
      .d       (config_d),
      .q       (config_q),
      .mismatch(config_mismatch)
  );

  assign cfg.cfg            = config_q;

  // ---------------------------------------------------------------------------
  // Link state per port
  // ---------------------------------------------------------------------------

  // Port 0 is the management port and has no link
  assign link_up[0]         = 1'b1;
  assign link_dead[0]       = 1'b0;
  assign port_masked[0]     = 1'b0;
  assign reopen[0]          = 1'b0;
  assign port_dead[0]       = 1'b0;
  assign port_restarting[0] = 1'b0;
  assign state_mismatch[0]  = 1'b0;
  assign port[0].restart    = 1'b0;
  assign unused_port_zero   = port_restart[0] ^ port_reenable[0] ^ link_dead[0];
  assign unused_retrain[0]  = 1'b0;

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_port
    link_state_t state_q;
    link_state_t state_d;

    logic restart_req;

    assign link_up[p]        = port[p].link_up;
    assign unused_retrain[p] = port[p].link_retrain;
    assign link_dead[p]      = port[p].link_dead;
    assign restart_req       = port[p].restart_req;

    always_comb begin
      state_d = state_q;

      // Dead until the link is up again
      if (link_dead[p]) begin
        state_d.dead = 1'b1;
      end else if (link_up[p]) begin
        state_d.dead = 1'b0;
      end

      // Masked until management re-enables a port whose link is up
      if (link_dead[p]) begin
        state_d.masked = 1'b1;
      end else if (port_reenable[p] && link_up[p]) begin
        state_d.masked = 1'b0;
      end

      // Restart window
      if (port_restart[p] || restart_req) begin
        state_d.restart_count = RESTART_W'(RESTART_CYCLES);
      end else if (state_q.restart_count != '0) begin
        state_d.restart_count = state_q.restart_count - 1'b1;
      end
    end

    hmk_tmr_reg #(
        .WIDTH      (STATE_W),
        .RESET_VALUE('0)
    ) u_state (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (1'b1),
        .d       (state_d),
        .q       (state_q),
        .mismatch(state_mismatch[p])
    );

    assign reopen[p]          = state_q.masked && !state_d.masked;
    assign port[p].restart    = (state_q.restart_count != '0);
    assign port_masked[p]     = state_q.masked;
    assign port_dead[p]       = state_q.dead;
    assign port_restarting[p] = (state_q.restart_count != '0);
  end

  assign port_up = link_up;

  // ---------------------------------------------------------------------------
  // Live ports
  // ---------------------------------------------------------------------------

  assign live_d  = config_q.port_enable & link_up & ~port_masked & ~port_restarting;

  // Voted as well, because a live bit that flips for one cycle can hand a
  // head to a dead port, and that route would be kept.
  hmk_tmr_reg #(
      .WIDTH      (NUM_PORTS),
      .RESET_VALUE('0)
  ) u_live (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (live_d),
      .q       (live_q),
      .mismatch(live_mismatch)
  );

  assign cfg.port_live = live_q;

  // ---------------------------------------------------------------------------
  // VC0 of a link group
  // ---------------------------------------------------------------------------

  // VC0 flits sent and not yet credited, per port. It follows the same spends,
  // returns and restarts as the output credit mirror, so it is zero exactly
  // when every VC0 flit sent on the port has left the neighbor's buffer.
  typedef struct packed {
    logic [NUM_PORTS-1:0][HELD_W-1:0]  outstanding;
    logic [NUM_PORTS-1:0]              closing;
    logic [NUM_PORTS-1:0][QUIET_W-1:0] quiet_count;
  } vc0_state_t;

  vc0_state_t                 vc0_q;
  vc0_state_t                 vc0_d;
  logic       [NUM_PORTS-1:0] carrier_quiet;
  logic       [NUM_PORTS-1:0] group_quiet;
  logic       [NUM_PORTS-1:0] group_reopen;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      vc0_d.outstanding[p] = vc0_q.outstanding[p];
      if (p == 0) begin
        vc0_d.outstanding[p] = '0;
      end else if (vc0_load[p]) begin
        vc0_d.outstanding[p] = vc0_held[p];
      end else if (vc0_spend[p] && !vc0_return[p]) begin
        vc0_d.outstanding[p] = vc0_q.outstanding[p] + 1'b1;
      end else if (!vc0_spend[p] && vc0_return[p] && vc0_q.outstanding[p] != '0) begin
        vc0_d.outstanding[p] = vc0_q.outstanding[p] - 1'b1;
      end
      carrier_quiet[p] = (vc0_q.outstanding[p] == '0) && !vc0_spend[p];
    end
  end

  // A port that is not live carries no VC0, and its count waits for the
  // restart of its mirror.
  always_comb begin
    for (int g = 0; g < NUM_PORTS; g++) begin
      group_quiet[g]  = 1'b1;
      group_reopen[g] = 1'b0;
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (config_q.link_group[p] == PORT_W'(g)) begin
          group_quiet[g]  = group_quiet[g] && (carrier_quiet[p] || !live_q[p]);
          group_reopen[g] = group_reopen[g] || reopen[p];
        end
      end
    end
  end

  // A re-enable closes the group's VC0 for at least QUIET_CYCLES. It opens
  // again after that many cycles in a row with no VC0 flit outstanding on any
  // live port of the group. Heads acknowledged before the hold took effect
  // are granted within that run, because VC0 wins every switch stage.
  always_comb begin
    vc0_d.closing     = vc0_q.closing;
    vc0_d.quiet_count = vc0_q.quiet_count;
    for (int g = 0; g < NUM_PORTS; g++) begin
      if (group_reopen[g]) begin
        vc0_d.closing[g]     = 1'b1;
        vc0_d.quiet_count[g] = QUIET_W'(QUIET_CYCLES);
      end else if (vc0_q.closing[g]) begin
        if (!group_quiet[g]) begin
          vc0_d.quiet_count[g] = QUIET_W'(QUIET_CYCLES);
        end else if (vc0_q.quiet_count[g] != '0) begin
          vc0_d.quiet_count[g] = vc0_q.quiet_count[g] - 1'b1;
        end else begin
          vc0_d.closing[g] = 1'b0;
        end
      end
    end
  end

  hmk_tmr_reg #(
      .WIDTH      ($bits(vc0_state_t)),
      .RESET_VALUE('0)
  ) u_vc0 (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (vc0_d),
      .q       (vc0_q),
      .mismatch(vc0_mismatch)
  );

  assign cfg.vc0_closing = vc0_q.closing;

  // ---------------------------------------------------------------------------
  // Packet timeout
  // ---------------------------------------------------------------------------

  hmk_fault_timeout u_timeout (
      .clk            (clk),
      .rst_n          (rst_n),
      .packet_timeout (config_q.packet_timeout),
      .timeout        (timeout),
      .upset_corrected(timeout_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Vote monitor
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected_q <= 1'b0;
    end else begin
      corrected_q <= config_mismatch || (|state_mismatch) || live_mismatch || timeout_mismatch
          || vc0_mismatch || upset_corrected;
    end
  end

  assign vote_corrected = corrected_q;

endmodule
