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
    input logic [hmk_pkg::NUM_PORTS-1:0] vc0_release,
    input logic [hmk_pkg::NUM_PORTS-1:0] vc0_owned,
    input logic [hmk_pkg::NUM_PORTS-1:0][2:0] vc0_refund,
    input logic [hmk_pkg::NUM_PORTS-1:0] route_no_port,
    input logic [hmk_pkg::NUM_PORTS-1:0][1:0] dead_heads,
    output logic [hmk_pkg::NUM_PORTS-1:0] no_port_event,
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
  localparam int unsigned RESTART_LEAVES = 2;
  localparam int unsigned LEAF_PORT = 0;
  localparam int unsigned LEAF_STATUS = 1;
  localparam int unsigned SETTLE_CYCLES = 2;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam int unsigned BACKLOG_W = 4;
  localparam int unsigned DOWN_W = 12;
  localparam logic [DOWN_W-1:0] DOWN_BASE = DOWN_W'(256);

  typedef struct packed {
    logic                 masked;
    logic                 dead;
    logic [RESTART_W-1:0] restart_count;
    logic                 was_up;
    logic [DOWN_W-1:0]    down_count;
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
  logic                 vc0_mismatch;
  logic                 live_mismatch;
  logic                 timeout_mismatch;
  logic                 drop_mismatch;
  logic [DOWN_W-1:0]    settle_time;
  logic [NUM_PORTS-1:0] gone;
  logic [NUM_PORTS-1:0] ever_up;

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

  // Settle time: eight heartbeat periods and 256 cycles
  assign settle_time = {1'b0, config_q.heartbeat_period, 3'b000} + DOWN_BASE;

  // Port 0 is the management port and has no link
  assign link_up[0]         = 1'b1;
  assign link_dead[0]       = 1'b0;
  assign port_masked[0]     = 1'b0;
  assign port_dead[0]       = 1'b0;
  assign port_restarting[0] = 1'b0;
  assign state_mismatch[0]  = 1'b0;
  assign port[0].restart    = 1'b0;
  assign port[0].restart_next = 1'b0;
  assign port[0].settle_death = 1'b0;
  assign unused_port_zero   = port_restart[0] ^ port_reenable[0] ^ link_dead[0];
  assign unused_retrain[0]  = 1'b0;
  assign gone[0]            = 1'b0;
  assign ever_up[0]         = 1'b1;

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_port
    link_state_t                      state_q;
    link_state_t                      state_d;
    logic        [RESTART_LEAVES-1:0] restart_q;
    logic                             state_copy_mismatch;
    logic        [RESTART_LEAVES-1:0] restart_mismatch;

    logic restart_req;
    logic expired;

    assign link_up[p]        = port[p].link_up;
    assign unused_retrain[p] = port[p].link_retrain;
    assign link_dead[p]      = port[p].link_dead;
    assign restart_req       = port[p].restart_req;

    // The settle time runs out in this cycle for a link still down
    assign expired = state_q.was_up && !link_up[p] && (state_q.down_count < settle_time)
        && (state_q.down_count + 1'b1 >= settle_time);

    always_comb begin
      state_d = state_q;

      // Dead until the link is up again
      if (link_dead[p] || (expired && !state_q.masked)) begin
        state_d.dead = 1'b1;
      end else if (link_up[p]) begin
        state_d.dead = 1'b0;
      end

      // Masked until management re-enables a port whose link is up
      if (link_dead[p] || expired) begin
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

      // Cycles without the link since it was last up
      if (link_up[p]) begin
        state_d.was_up     = 1'b1;
        state_d.down_count = '0;
      end else if (state_q.was_up && state_q.down_count < settle_time) begin
        state_d.down_count = state_q.down_count + 1'b1;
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
        .mismatch(state_copy_mismatch)
    );

    // The restart is decoded from the next count and registered, so that the
    // link and buffer of the port, and the status and live logic, each get a
    // voted register of their own instead of a decode of the voted count.
    // Each leaf equals a non-zero count in every cycle.
    for (genvar leaf = 0; leaf < RESTART_LEAVES; leaf++) begin : g_restart
      hmk_tmr_reg #(
          .WIDTH      (1),
          .RESET_VALUE(1'b0)
      ) u_restart (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (1'b1),
          .d       (state_d.restart_count != '0),
          .q       (restart_q[leaf]),
          .mismatch(restart_mismatch[leaf])
      );
    end

    assign state_mismatch[p] = state_copy_mismatch || (|restart_mismatch);

    // The next restart carries the reset as well, so that it equals the
    // registered restart of the following cycle in every cycle
    assign port[p].restart      = restart_q[LEAF_PORT];
    assign port[p].restart_next = rst_n && (state_d.restart_count != '0);

    // The link takes the settle time as its own death decision
    assign port[p].settle_death = expired && !state_q.masked;
    assign port_masked[p]     = state_q.masked;
    assign port_dead[p]       = state_q.dead;
    assign port_restarting[p] = restart_q[LEAF_STATUS];
    assign gone[p]            = !link_up[p] && state_q.down_count >= settle_time;
    assign ever_up[p]         = state_q.was_up;
  end

  assign port_up = link_up;

  // Dead from the decision cycle, so that no output VC of the port is granted
  // while the registered state catches up
  assign cfg.port_dead = link_dead | port_dead;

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

  // outstanding: VC0 flits sent and not yet credited, following the same
  // spends, returns and restarts as the output credit mirror. inflow: VC0
  // flits held in the input buffer when the link left up, less those the
  // buffer has released since.
  typedef struct packed {
    logic [NUM_PORTS-1:0][HELD_W-1:0]   outstanding;
    logic [NUM_PORTS-1:0][HELD_W-1:0]   inflow;
    logic [NUM_PORTS-1:0]               was_up;
    logic [NUM_PORTS-1:0]               closing;
    logic [NUM_PORTS-1:0]               claimed;
    logic [NUM_PORTS-1:0]               owned;
    logic [NUM_PORTS-1:0][SETTLE_W-1:0] settle;
    logic [NUM_PORTS-1:0]               moved;
    logic [NUM_PORTS-1:0][PORT_W-1:0]   old_group;
  } vc0_state_t;

  vc0_state_t                               vc0_q;
  vc0_state_t                               vc0_d;
  logic       [NUM_PORTS-1:0]               live_change;
  logic       [NUM_PORTS-1:0]               close_now;
  logic       [NUM_PORTS-1:0]               claim_now;
  logic       [NUM_PORTS-1:0]               claim;
  logic       [NUM_PORTS-1:0][  PORT_W-1:0] claim_port;
  logic       [NUM_PORTS-1:0][  HELD_W-1:0] inflow_held;
  logic       [NUM_PORTS-1:0][  HELD_W-1:0] outstanding_next;
  logic       [NUM_PORTS-1:0][  HELD_W-1:0] inflow_next;
  logic       [NUM_PORTS-1:0]               settled;
  logic       [NUM_PORTS-1:0]               group_settled;
  logic       [NUM_PORTS-1:0]               moved_next;
  logic       [NUM_PORTS-1:0][  PORT_W-1:0] old_group_next;
  logic       [NUM_PORTS-1:0]               closing_next;
  logic       [NUM_PORTS-1:0][SETTLE_W-1:0] settle_next;
  logic                                     group_write;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_claim
    assign claim[p]       = timeout[p].vc0_claim;
    assign claim_port[p]  = timeout[p].vc0_claim_port;
    assign inflow_held[p] = port[p].held[VC_CONTROL];
  end

  // Flits sent and not yet credited. A flit that the output queue drops is
  // refunded there and leaves the count as a returned credit would.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [HELD_W+1:0] count;
      count = {2'b00, vc0_q.outstanding[p]} + ($bits(count))'(vc0_spend[p])
          - ($bits(count))'(vc0_return[p]) - ($bits(count))'(vc0_refund[p]);
      outstanding_next[p] = count[HELD_W+1] ? '0 : count[HELD_W-1:0];
      if (p == 0) begin
        outstanding_next[p] = '0;
      end else if (vc0_load[p]) begin
        outstanding_next[p] = vc0_held[p];
      end
    end
  end

  // Route records that hold or request a VC0 output, by port
  always_comb begin
    claim_now = '0;
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (claim[q]) begin
        claim_now[claim_port[q]] = 1'b1;
      end
    end
  end

  // A port is settled once no VC0 packet is committed to it and its VC0 flits
  // are back, or its link has stayed down for the settle time. A packet still
  // committed to a dead port keeps it unsettled until the packet is cut.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      settled[p] = (p == 0) || (!vc0_q.claimed[p] && !vc0_q.owned[p]
          && (!ever_up[p] || gone[p] || (link_up[p] && vc0_q.outstanding[p] == '0)));
    end
  end

  // Every change of the live set closes the group, and a group write closes
  // all of them
  assign group_write = cfg_we && (cfg_wmask.link_group != '0);

  // A port moved to another group by a write still counts in its old group
  // until both groups have opened, because it may carry VC0 of either
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      moved_next[p]     = vc0_q.moved[p];
      old_group_next[p] = vc0_q.old_group[p];
      if (vc0_q.moved[p] && !vc0_q.closing[vc0_q.old_group[p]]
          && !vc0_q.closing[config_q.link_group[p]]) begin
        moved_next[p] = 1'b0;
      end
      if (group_write && !vc0_q.moved[p] && config_d.link_group[p] != config_q.link_group[p]) begin
        moved_next[p]     = 1'b1;
        old_group_next[p] = config_q.link_group[p];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      live_change[p] = (p != 0) && (live_d[p] != live_q[p]);
    end
    for (int g = 0; g < NUM_PORTS; g++) begin
      close_now[g]     = group_write;
      group_settled[g] = 1'b1;
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (config_q.link_group[p] == PORT_W'(g)) begin
          close_now[g] = close_now[g] || live_change[p];
        end
        if (config_q.link_group[p] == PORT_W'(g)
            || (vc0_q.moved[p] && vc0_q.old_group[p] == PORT_W'(g))) begin
          group_settled[g] = group_settled[g] && settled[p];
        end
      end
    end
  end

  // The group opens after SETTLE_CYCLES settled. The claims are registered,
  // and the settle time covers a head acknowledged in the cycle the close
  // took effect.
  always_comb begin
    closing_next = vc0_q.closing;
    settle_next  = vc0_q.settle;
    for (int g = 0; g < NUM_PORTS; g++) begin
      if (close_now[g]) begin
        closing_next[g] = 1'b1;
        settle_next[g]  = SETTLE_W'(SETTLE_CYCLES);
      end else if (vc0_q.closing[g]) begin
        if (!group_settled[g]) begin
          settle_next[g] = SETTLE_W'(SETTLE_CYCLES);
        end else if (vc0_q.settle[g] != '0) begin
          settle_next[g] = vc0_q.settle[g] - 1'b1;
        end else begin
          closing_next[g] = 1'b0;
        end
      end
    end
  end

  // Receiver hold. The held count already excludes the credit sent in the
  // same cycle, so the release of that cycle is not subtracted again.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      inflow_next[p] = vc0_q.inflow[p];
      if (p == 0 || port_restarting[p]) begin
        inflow_next[p] = '0;
      end else if (vc0_q.was_up[p] && !link_up[p]) begin
        inflow_next[p] = inflow_held[p];
      end else if (vc0_release[p] && vc0_q.inflow[p] != '0) begin
        inflow_next[p] = vc0_q.inflow[p] - 1'b1;
      end
    end
  end

  always_comb begin
    vc0_d.outstanding = outstanding_next;
    vc0_d.inflow      = inflow_next;
    vc0_d.was_up      = link_up;
    vc0_d.closing     = closing_next;
    vc0_d.claimed     = claim_now;
    vc0_d.owned       = vc0_owned;
    vc0_d.settle      = settle_next;
    vc0_d.moved       = moved_next;
    vc0_d.old_group   = old_group_next;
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

  always_comb begin
    for (int q = 0; q < NUM_PORTS; q++) begin
      cfg.vc0_inflow_hold[q] = 1'b0;
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (p != q && config_q.link_group[p] == config_q.link_group[q]
            && vc0_q.inflow[p] != '0) begin
          cfg.vc0_inflow_hold[q] = 1'b1;
        end
      end
    end
  end

  assign cfg.vc0_closing = vc0_q.closing;

  // ---------------------------------------------------------------------------
  // Drops without a live port
  // ---------------------------------------------------------------------------

  // DROP_NO_PORT of a port counts its own routing drops and the heads its
  // dropping output discarded. Up to three events arrive in a cycle, and the
  // counter takes one, so the rest wait in a backlog.
  logic [NUM_PORTS-1:0][BACKLOG_W-1:0] backlog_q;
  logic [NUM_PORTS-1:0][BACKLOG_W-1:0] backlog_d;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [BACKLOG_W:0] total;
      total = (BACKLOG_W + 1)'(backlog_q[p]) + (BACKLOG_W + 1)'(route_no_port[p])
          + (BACKLOG_W + 1)'(dead_heads[p]);
      no_port_event[p] = (total != '0);
      total = total - (BACKLOG_W + 1)'(no_port_event[p]);
      backlog_d[p] = total[BACKLOG_W] ? '1 : total[BACKLOG_W-1:0];
    end
  end

  hmk_tmr_reg #(
      .WIDTH      ($bits(backlog_q)),
      .RESET_VALUE('0)
  ) u_backlog (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (backlog_d),
      .q       (backlog_q),
      .mismatch(drop_mismatch)
  );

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
          || vc0_mismatch || drop_mismatch || upset_corrected;
    end
  end

  assign vote_corrected = corrected_q;

endmodule
