// =============================================================================
// hmk_router.sv
// Router top level with flat ports
// =============================================================================

module hmk_router
  import hmk_pkg::*;
(
    input logic clk,
    input logic rst_core_n,
    input logic rst_apb_n,

    input  logic [NUM_PORTS-1:1]             link_rx_valid,
    input  logic [NUM_PORTS-1:1][LINK_W-1:0] link_rx_word,
    output logic [NUM_PORTS-1:1]             link_tx_valid,
    output logic [NUM_PORTS-1:1][LINK_W-1:0] link_tx_word,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [15:0] paddr,
    input  logic [31:0] pwdata,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    output logic irq
);

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------

  // Core reset leaves: one per port, one per table group, then the shared
  // units and the submodules of hmk_mgmt
  localparam int unsigned LEAF_TABLE = NUM_PORTS;
  localparam int unsigned LEAF_SWITCH = NUM_PORTS + NUM_GROUPS;
  localparam int unsigned LEAF_FAULT = LEAF_SWITCH + 1;
  localparam int unsigned LEAF_MGMT = LEAF_SWITCH + 2;
  localparam int unsigned LEAF_COST = LEAF_MGMT + hmk_mgmt_pkg::MGMT_LEAVES;
  localparam int unsigned CORE_LEAVES = LEAF_COST + 1;
  localparam int unsigned RESET_COPIES = 3;

  logic [RESET_COPIES-1:0] core_copy_rst_n;
  logic                    core_next_rst_n;
  logic [ CORE_LEAVES-1:0] rst_n;
  logic                    apb_rst_n;

  // The core takes the copies of its synchronizer and the APB the vote
  /* verilator lint_off PINCONNECTEMPTY */
  hmk_rst_sync_voted #(
      .MIN_CYCLES(CORE_RESET_CYCLES)
  ) u_core_rst_sync (
      .clk       (clk),
      .rst_in_n  (rst_core_n),
      .copy_rst_n(core_copy_rst_n),
      .rst_n     (core_next_rst_n)
  );

  // Each unit takes the core reset from a registered leaf one cycle after
  // the synchronizer, and the copies are voted only at the leaf outputs.
  // A single net to every reset load could not be timed at the clock, and a
  // transient on a voted net ahead of the leaves would reset the whole
  // router for one cycle. The links also take the vote of the copies as the
  // next value of their leaves, to clear their outputs a cycle ahead.
  hmk_rst_tree #(
      .LEAVES(CORE_LEAVES)
  ) u_core_rst_tree (
      .clk     (clk),
      .rst_in_n(core_copy_rst_n),
      .rst_n   (rst_n)
  );

  // The APB reset reaches hmk_mgmt alone, so its voted output is already a
  // net of one group and it has no leaf
  hmk_rst_sync_voted u_apb_rst_sync (
      .clk       (clk),
      .rst_in_n  (rst_apb_n),
      .copy_rst_n(),
      .rst_n     (apb_rst_n)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Unit connections
  // ---------------------------------------------------------------------------

  hmk_flit_if rx_flit[NUM_PORTS] ();
  hmk_credit_if return_credit[NUM_PORTS] ();
  hmk_credit_if rx_credit[NUM_PORTS] ();
  hmk_mirror_if mirror[NUM_PORTS] ();
  hmk_txq_if txq[NUM_PORTS] ();
  hmk_port_ctrl_if port_ctrl[NUM_PORTS] ();
  hmk_timeout_if timeout[NUM_PORTS] ();
  hmk_front_if front[NUM_PORTS] ();
  hmk_route_if route[NUM_PORTS] ();
  hmk_xbar_if xbar_out[NUM_PORTS] ();
  hmk_outcredit_if out_credit[NUM_PORTS] ();
  hmk_cfg_if cfg_bus ();
  hmk_table_access_if table_access[NUM_GROUPS] ();

  logic          [ NUM_PORTS-1:0][ESTIMATE_W-1:0] estimate;
  logic          [ NUM_PORTS-1:0][    HINT_W-1:0] hint_rx;
  logic          [ NUM_PORTS-1:0][    HINT_W-1:0] hint_port;
  logic          [    HINT_W-1:0]                 hint_router;
  logic          [ NUM_PORTS-1:0][ NUM_PORTS-1:0] cost_before;
  logic          [ NUM_PORTS-1:0][    COST_W-1:0] cost;

  link_events_t  [ NUM_PORTS-1:0]                 link_events;
  inbuf_events_t [ NUM_PORTS-1:0]                 inbuf_events;
  route_events_t [ NUM_PORTS-1:0]                 route_events;
  outq_events_t  [ NUM_PORTS-1:0]                 outq_events;
  logic          [ NUM_PORTS-1:0][           1:0] dead_heads;
  logic          [ NUM_PORTS-1:0]                 port_dead;
  logic          [ NUM_PORTS-1:0][           2:0] vc0_refund;
  table_events_t [NUM_GROUPS-1:0]                 table_events;

  logic          [ NUM_PORTS-1:0][     SEQ_W-1:0] link_replay_unknown;
  logic          [ NUM_PORTS-1:0][     SEQ_W-1:0] link_rx_expected;
  logic          [ NUM_PORTS-1:0]                 link_rx_kept;
  logic          [ NUM_PORTS-1:0][WINDOW_GEN_W-1:0] link_window_generation;
  logic          [ NUM_PORTS-1:0]                 port_resolve;
  logic                                           resolve_known;
  logic          [     SEQ_W-1:0]                 resolve_expected;
  logic          [WINDOW_GEN_W-1:0]               resolve_generation;
  logic          [ NUM_PORTS-1:0]                 link_vote_corrected;

  // ---------------------------------------------------------------------------
  // Link ports
  // ---------------------------------------------------------------------------

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_resolve
    assign port_ctrl[port].resolve_write    = port_resolve[port];
    assign port_ctrl[port].resolve_known    = resolve_known;
    assign port_ctrl[port].resolve_expected = resolve_expected;
    assign port_ctrl[port].resolve_generation = resolve_generation;
  end

  for (genvar port = 1; port < NUM_PORTS; port++) begin : g_link
    hmk_link u_link (
        .clk             (clk),
        .rst_n           (rst_n[port]),
        .rst_next_n      (core_next_rst_n),
        .rx_valid        (link_rx_valid[port]),
        .rx_word         (link_word_t'(link_rx_word[port])),
        .tx_valid        (link_tx_valid[port]),
        .tx_word         (link_tx_word[port]),
        .rx_flit         (rx_flit[port]),
        .return_credit   (return_credit[port]),
        .rx_credit       (rx_credit[port]),
        .mirror          (mirror[port]),
        .tx_flit         (txq[port]),
        .ctrl            (port_ctrl[port]),
        .heartbeat_period(cfg_bus.cfg.heartbeat_period),
        .hint_tx         (hint_router),
        .hint_rx         (hint_rx[port]),
        .events          (link_events[port]),
        .replay_unknown  (link_replay_unknown[port]),
        .rx_expected_number(link_rx_expected[port]),
        .rx_kept         (link_rx_kept[port]),
        .window_generation(link_window_generation[port]),
        .vote_corrected  (link_vote_corrected[port])
    );
  end

  // Management port has no link
  assign hint_rx[0]                = '0;
  assign link_events[0]            = '0;
  assign link_replay_unknown[0]    = '0;
  assign link_rx_expected[0]       = '0;
  assign link_rx_kept[0]           = 1'b0;
  assign link_window_generation[0] = '0;
  assign link_vote_corrected[0]    = 1'b0;
  assign port_ctrl[0].link_up      = 1'b1;
  assign port_ctrl[0].link_dead    = 1'b0;
  assign port_ctrl[0].link_retrain = 1'b0;
  assign mirror[0].load            = 1'b0;
  assign mirror[0].count           = '0;

  // ---------------------------------------------------------------------------
  // Input side
  // ---------------------------------------------------------------------------

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_input
    localparam int unsigned SLOTS = (port == MGMT_PORT) ? MGMT_INBUF_SLOTS : INBUF_SLOTS;
    localparam int unsigned RESERVED = (port == MGMT_PORT) ? MGMT_VC_RESERVED : VC_RESERVED;
    localparam int unsigned SHARED = (port == MGMT_PORT) ? MGMT_SHARED_POOL : SHARED_POOL;

    hmk_inbuf #(
        .SLOTS   (SLOTS),
        .RESERVED(RESERVED),
        .SHARED  (SHARED)
    ) u_inbuf (
        .clk    (clk),
        .rst_n  (rst_n[port]),
        .in     (rx_flit[port]),
        .credit (return_credit[port]),
        .front  (front[port]),
        .ctrl   (port_ctrl[port]),
        .timeout(timeout[port]),
        .events (inbuf_events[port])
    );
  end

  // ---------------------------------------------------------------------------
  // Route tables and route units, one table copy per group of eight ports
  // ---------------------------------------------------------------------------

  hmk_costorder u_costorder (
      .clk     (clk),
      .rst_n   (rst_n[LEAF_COST]),
      .estimate(estimate),
      .hint    (hint_rx),
      .cfg     (cfg_bus),
      .order   (cost_before),
      .cost    (cost)
  );

  logic [ NUM_PORTS-1:0] route_upset;
  logic [NUM_GROUPS-1:0] table_upset;

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    hmk_lookup_if lookup[GROUP_SIZE] ();

    hmk_table #(
        .GROUP(group)
    ) u_table (
        .clk            (clk),
        .rst_n          (rst_n[LEAF_TABLE+group]),
        .lookup         (lookup),
        .access         (table_access[group]),
        .cfg            (cfg_bus),
        .events         (table_events[group]),
        .upset_corrected(table_upset[group])
    );

    for (genvar member = 0; member < GROUP_SIZE; member++) begin : g_member
      localparam int unsigned PORT = group * GROUP_SIZE + member;

      // The large build starts every lookup from staging until its early
      // lookup is measured at the top level
      hmk_route #(
          .PORT        (PORT),
          .EARLY_LOOKUP(NUM_PORTS <= GROUP_SIZE)
      ) u_route (
          .clk            (clk),
          .rst_n          (rst_n[PORT]),
          .front          (front[PORT]),
          .arrival        (rx_flit[PORT]),
          .lookup         (lookup[member]),
          .route          (route[PORT]),
          .timeout        (timeout[PORT]),
          .cfg            (cfg_bus),
          .order          (cost_before),
          .cost           (cost),
          .events         (route_events[PORT]),
          .upset_corrected(route_upset[PORT])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Switch core
  // ---------------------------------------------------------------------------

  // Repaired copies in the switch core and output queues
  logic                 switch_vote_corrected;
  logic [NUM_PORTS-1:0] vc0_owned;
  logic [NUM_PORTS-1:0] outq_vote_corrected;

  if (NUM_PORTS > GROUP_SIZE) begin : g_switch
    hmk_switch_large u_switch (
        .clk           (clk),
        .rst_n         (rst_n[LEAF_SWITCH]),
        .front         (front),
        .route         (route),
        .credit        (out_credit),
        .out           (xbar_out),
        .cfg           (cfg_bus),
        .vc0_owned     (vc0_owned),
        .vote_corrected(switch_vote_corrected)
    );
  end else begin : g_switch
    hmk_switch u_switch (
        .clk           (clk),
        .rst_n         (rst_n[LEAF_SWITCH]),
        .front         (front),
        .route         (route),
        .credit        (out_credit),
        .out           (xbar_out),
        .cfg           (cfg_bus),
        .vc0_owned     (vc0_owned),
        .vote_corrected(switch_vote_corrected)
    );
  end

  // ---------------------------------------------------------------------------
  // Output side
  // ---------------------------------------------------------------------------

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_output
    hmk_outq #(
        .PORT      (port),
        .LANE_DEPTH(OUTQ_LANE_DEPTH),
        .IN_FLIGHT (OUTQ_IN_FLIGHT)
    ) u_outq (
        .clk           (clk),
        .rst_n         (rst_n[port]),
        .in            (xbar_out[port]),
        .credit        (out_credit[port]),
        .rx_credit     (rx_credit[port]),
        .mirror        (mirror[port]),
        .tx            (txq[port]),
        .cfg           (cfg_bus),
        .estimate      (estimate[port]),
        .hint          (hint_port[port]),
        .port_dead     (port_dead[port]),
        .events        (outq_events[port]),
        .dead_heads    (dead_heads[port]),
        .control_refund(vc0_refund[port]),
        .vote_corrected(outq_vote_corrected[port])
    );
  end

  // Router hint: most congested output, one cycle late
  always_ff @(posedge clk) begin
    if (!rst_n[LEAF_COST]) begin
      hint_router <= '0;
    end else begin
      hint_router <= max_hint(hint_port);
    end
  end

  function automatic logic [HINT_W-1:0] max_hint(input logic [NUM_PORTS-1:0][HINT_W-1:0] hints);
    logic [HINT_W-1:0] result;
    result = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (hints[port] > result) result = hints[port];
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Fault handling and management
  // ---------------------------------------------------------------------------

  logic                            cfg_we;
  cfg_t                            cfg_wmask;
  cfg_t                            cfg_wdata;
  logic [NUM_PORTS-1:0]            port_restart;
  logic [NUM_PORTS-1:0]            port_reenable;
  logic [NUM_PORTS-1:0]            port_masked;
  logic [NUM_PORTS-1:0]            port_up;
  logic [NUM_PORTS-1:0]            port_restarting;
  logic [NUM_PORTS-1:0]            flush_request;
  logic                            vote_corrected;


  // Buffer flushes after a pointer or free-list error, for the FLUSH cause
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_flush
    assign flush_request[port] = port_ctrl[port].restart_req;
  end

  // VC0 credit traffic of each port, for the link group rule
  logic [NUM_PORTS-1:0]             vc0_spend;
  logic [NUM_PORTS-1:0]             vc0_return;
  logic [NUM_PORTS-1:0]             vc0_load;
  logic [NUM_PORTS-1:0][HELD_W-1:0] vc0_held;
  logic [NUM_PORTS-1:0]             vc0_release;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_vc0
    assign vc0_spend[port]  = out_credit[port].spend && out_credit[port].spend_vc == VC_W'(VC_CONTROL);
    assign vc0_return[port] = rx_credit[port].valid && rx_credit[port].vc == VC_W'(VC_CONTROL);
    assign vc0_load[port] = mirror[port].load;
    assign vc0_held[port] = mirror[port].count[VC_CONTROL];
    assign vc0_release[port] = return_credit[port].valid
        && return_credit[port].vc == VC_W'(VC_CONTROL);
  end

  // DROP_NO_PORT also counts heads dropped at a dropping output
  logic          [NUM_PORTS-1:0] route_no_port;
  logic          [NUM_PORTS-1:0] no_port_event;
  route_events_t [NUM_PORTS-1:0] counted_route_events;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      route_no_port[port] = route_events[port].drop_no_port;
      counted_route_events[port] = route_events[port];
      counted_route_events[port].drop_no_port = no_port_event[port];
    end
  end

  hmk_fault u_fault (
      .clk            (clk),
      .rst_n          (rst_n[LEAF_FAULT]),
      .cfg            (cfg_bus),
      .port           (port_ctrl),
      .timeout        (timeout),
      .cfg_we         (cfg_we),
      .cfg_wmask      (cfg_wmask),
      .cfg_wdata      (cfg_wdata),
      .port_restart   (port_restart),
      .port_reenable  (port_reenable),
      .port_masked    (port_masked),
      .port_dead      (port_dead),
      .port_up        (port_up),
      .port_restarting(port_restarting),
      .upset_corrected((|route_upset) || (|table_upset)),
      .vc0_spend      (vc0_spend),
      .vc0_return     (vc0_return),
      .vc0_load       (vc0_load),
      .vc0_held       (vc0_held),
      .vc0_release    (vc0_release),
      .vc0_owned      (vc0_owned),
      .vc0_refund     (vc0_refund),
      .route_no_port  (route_no_port),
      .dead_heads     (dead_heads),
      .no_port_event  (no_port_event),
      .vote_corrected (vote_corrected)
  );

  // Repair pulses, one bit per source
  localparam int unsigned REPAIR_SOURCES = 2 + 2 * NUM_PORTS;

  logic [REPAIR_SOURCES-1:0] repaired;

  assign repaired = {
    outq_vote_corrected, link_vote_corrected, switch_vote_corrected, vote_corrected
  };

  hmk_mgmt #(
      .REPAIR_SOURCES(REPAIR_SOURCES)
  ) u_mgmt (
      .clk            (clk),
      .rst_n          (rst_n[LEAF_MGMT+:hmk_mgmt_pkg::MGMT_LEAVES]),
      .apb_rst_n      (apb_rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .link_events    (link_events),
      .inbuf_events   (inbuf_events),
      .route_events   (counted_route_events),
      .outq_events    (outq_events),
      .table_events   (table_events),
      .table_access   (table_access),
      .cfg            (cfg_bus),
      .cfg_we         (cfg_we),
      .cfg_wmask      (cfg_wmask),
      .cfg_wdata      (cfg_wdata),
      .port_restart   (port_restart),
      .port_reenable  (port_reenable),
      .port_masked    (port_masked),
      .port_dead      (port_dead),
      .port_up        (port_up),
      .port_restarting(port_restarting),
      .flush_request  (flush_request),
      .repaired       (repaired),
      .replay_unknown (link_replay_unknown),
      .rx_expected    (link_rx_expected),
      .rx_kept        (link_rx_kept),
      .window_generation(link_window_generation),
      .port_resolve   (port_resolve),
      .resolve_known  (resolve_known),
      .resolve_expected(resolve_expected),
      .resolve_generation(resolve_generation),
      .response       (rx_flit[0]),
      .response_credit(return_credit[0]),
      .request        (txq[0]),
      .request_credit (rx_credit[0])
  );

endmodule
