// =============================================================================
// hmk_route.sv
// Route computation for the heads of one input port
// =============================================================================

module hmk_route #(
    parameter int unsigned PORT         = 0,
    parameter bit          EARLY_LOOKUP = 1'b1
) (
    input  logic                                                                    clk,
    input  logic                                                                    rst_n,
           hmk_front_if.route_side                                                  front,
           hmk_flit_if.lookahead                                                    arrival,
           hmk_lookup_if.route                                                      lookup,
           hmk_route_if.route                                                       route,
           hmk_timeout_if.route                                                     timeout,
           hmk_cfg_if.unit                                                          cfg,
    input  logic                   [hmk_pkg::NUM_PORTS-1:0][hmk_pkg::NUM_PORTS-1:0] order,
    input  logic                   [hmk_pkg::NUM_PORTS-1:0][   hmk_pkg::COST_W-1:0] cost,
    output hmk_pkg::route_events_t                                                  events,
    output logic                                                                    upset_corrected
);

  import hmk_pkg::*;

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_LOOKUP,
    STATE_ROUTED,
    STATE_ACKED,
    STATE_DROP,
    STATE_FLUSH
  } state_e;

  typedef enum logic [1:0] {
    DROP_RANGE,
    DROP_INVALID,
    DROP_UNCORRECT,
    DROP_NO_PORT
  } drop_e;

  localparam logic [NUM_VCS-1:0] MASK_CONTROL = NUM_VCS'(1) << VC_CONTROL;
  localparam logic [NUM_VCS-1:0] MASK_ESCAPE = NUM_VCS'(1) << VC_ESCAPE;
  localparam logic [NUM_VCS-1:0] MASK_ADAPTIVE = (NUM_VCS'(1) << VC_ADAPTIVE_A)
      | (NUM_VCS'(1) << VC_ADAPTIVE_B);
  localparam logic [NUM_PORTS-1:0] SELF = NUM_PORTS'(1) << PORT;
  localparam logic [TIMEOUT_W-1:0] WAIT_MAX = '1;
  localparam logic [COST_W-1:0] COST_MAX = '1;

  localparam int unsigned WAIT_SHIFT = 2;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic logic [NUM_PORTS-1:0] lowest(input logic [NUM_PORTS-1:0] set);
    return set & (~set + 1'b1);
  endfunction

  function automatic logic [PORT_W-1:0] encode(input logic [NUM_PORTS-1:0] onehot);
    logic [PORT_W-1:0] index;
    index = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (onehot[p]) begin
        index |= PORT_W'(p);
      end
    end
    return index;
  endfunction

  // Cheapest member of a set from the order matrix. A corrupted matrix can
  // leave no winner or several, so the lowest index settles both cases.
  function automatic logic [NUM_PORTS-1:0] cheapest(
      input logic [NUM_PORTS-1:0] set, input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] matrix);
    logic [NUM_PORTS-1:0] winners;
    for (int i = 0; i < NUM_PORTS; i++) begin
      winners[i] = set[i] && ((matrix[i] | ~set | (NUM_PORTS'(1) << i)) == '1);
    end
    return (|winners) ? lowest(winners) : lowest(set);
  endfunction

  function automatic logic [COST_W-1:0] cost_of(input logic [NUM_PORTS-1:0] onehot,
                                                input logic [NUM_PORTS-1:0][COST_W-1:0] costs);
    logic [COST_W-1:0] value;
    value = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      value |= costs[p] & {COST_W{onehot[p]}};
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Front heads
  // ---------------------------------------------------------------------------

  head_logical_t [NUM_VCS-1:0]             logical;
  head_path_t    [NUM_VCS-1:0]             path;
  logic          [NUM_VCS-1:0]             is_head;
  logic          [NUM_VCS-1:0]             is_path;
  logic          [NUM_VCS-1:0]             path_bad;
  logic          [NUM_VCS-1:0][PORT_W-1:0] path_port;
  logic                                    stamping;
  logic          [NUM_VCS-1:0]             held;
  logic          [NUM_VCS-1:0]             path_wait;

  assign stamping = cfg.cfg.edge_port[PORT] || (PORT == MGMT_PORT);

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      logical[v] = head_logical_t'(front.word[v].flit.data);
      path[v] = head_path_t'(front.word[v].flit.data);
      is_head[v] = front.valid[v]
          && (front.word[v].flit.kind == KIND_HEAD || front.word[v].flit.kind == KIND_SINGLE);
      is_path[v] = is_head[v] && path[v].path_mode;
      if (path[v].count == '0) begin
        path_port[v] = PORT_W'(MGMT_PORT);
        path_bad[v]  = 1'b0;
      end else begin
        path_port[v] = path[v].hop0[PORT_W-1:0];
        path_bad[v]  = 32'(path[v].count) > PATH_HOPS || 32'(path[v].hop0) >= NUM_PORTS
            || !cfg.port_live[path_port[v]];
      end
      held[v] = v == VC_CONTROL && cfg.cfg.vc0_hold && stamping && is_head[v] && !is_path[v];
      path_wait[v] = v == VC_CONTROL && is_path[v] && !path_bad[v]
          && path_port[v] != PORT_W'(MGMT_PORT) && cfg.vc0_closing[cfg.cfg.link_group[path_port[v]]];
    end
  end

  // Arriving head. Only the fields of the lookup are read.
  /* verilator lint_off UNUSEDSIGNAL */
  head_logical_t arrival_logical;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          arrival_table;

  assign arrival_logical = head_logical_t'(arrival.flit.data);
  assign arrival_table = EARLY_LOOKUP && arrival.unchecked && !arrival_logical.path_mode
      && (arrival.flit.kind == KIND_HEAD || arrival.flit.kind == KIND_SINGLE);

  // ---------------------------------------------------------------------------
  // Per-VC state
  // ---------------------------------------------------------------------------

  typedef struct packed {
    state_e               state;
    drop_e                reason;
    route_entry_t         entry;
    logic                 epoch;
    logic                 stamped;
    logic                 by_table;
    logic                 path;
    logic                 escape;
    logic                 misroute;
    logic                 unconfirmed;
    logic [TIMEOUT_W-1:0] wait_count;
    logic                 valid;
    logic [PORT_W-1:0]    port;
    logic [NUM_VCS-1:0]   mask;
    rewrite_t             rewrite;
  } vc_state_t;

  vc_state_t    [NUM_VCS-1:0]                vc_q;
  vc_state_t    [NUM_VCS-1:0]                vc_d;
  logic         [NUM_VCS-1:0]                vc_mismatch;

  state_e       [NUM_VCS-1:0]                state_q;
  drop_e        [NUM_VCS-1:0]                reason_q;
  route_entry_t [NUM_VCS-1:0]                entry_q;
  logic         [NUM_VCS-1:0]                epoch_q;
  logic         [NUM_VCS-1:0]                stamped_q;
  logic         [NUM_VCS-1:0]                table_q;
  logic         [NUM_VCS-1:0]                path_q;
  logic         [NUM_VCS-1:0]                escape_q;
  // VC0 and VC1 heads never take a non-minimal port
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [NUM_VCS-1:0]                misroute_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [NUM_VCS-1:0]                unconfirmed_q;
  logic         [NUM_VCS-1:0][TIMEOUT_W-1:0] wait_q;
  logic         [NUM_VCS-1:0]                valid_q;
  logic         [NUM_VCS-1:0][   PORT_W-1:0] port_q;
  logic         [NUM_VCS-1:0][  NUM_VCS-1:0] mask_q;
  rewrite_t     [NUM_VCS-1:0]                rewrite_q;

  // The route result feeds the allocators and the crossbar codeword, so the
  // whole record is voted and rewritten every cycle.
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    hmk_tmr_reg #(
        .WIDTH      ($bits(vc_state_t)),
        .RESET_VALUE('0)
    ) u_state (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (1'b1),
        .d       (vc_d[v]),
        .q       (vc_q[v]),
        .mismatch(vc_mismatch[v])
    );

    assign state_q[v]    = vc_q[v].state;
    assign reason_q[v]   = vc_q[v].reason;
    assign entry_q[v]    = vc_q[v].entry;
    assign epoch_q[v]    = vc_q[v].epoch;
    assign stamped_q[v]  = vc_q[v].stamped;
    assign table_q[v]    = vc_q[v].by_table;
    assign path_q[v]     = vc_q[v].path;
    assign escape_q[v]   = vc_q[v].escape;
    assign misroute_q[v] = vc_q[v].misroute;
    assign unconfirmed_q[v] = vc_q[v].unconfirmed;
    assign wait_q[v]     = vc_q[v].wait_count;
    assign valid_q[v]    = vc_q[v].valid;
    assign port_q[v]     = vc_q[v].port;
    assign mask_q[v]     = vc_q[v].mask;
    assign rewrite_q[v]  = vc_q[v].rewrite;
  end

  // ---------------------------------------------------------------------------
  // Lookup request
  // ---------------------------------------------------------------------------

  logic          [NUM_VCS-1:0] want;
  logic          [NUM_VCS-1:0] early;
  logic          [NUM_VCS-1:0] request;
  logic          [   VC_W-1:0] request_vc;
  logic                        request_early;
  logic          [ DEST_W-1:0] request_dest;
  logic                        request_epoch;
  logic                        request_misroute;
  logic          [NUM_VCS-1:0] issued;
  logic          [NUM_VCS-1:0] confirmed;
  logic          [NUM_VCS-1:0] response;
  logic          [NUM_VCS-1:0] final_response;

  // A head arriving at an empty VC asks for its lookup while its CRC is
  // still being checked. The next cycle confirms the lookup when the head
  // is at the front, and cancels it otherwise.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      want[v] = state_q[v] == STATE_IDLE && is_head[v] && !is_path[v] && !held[v]
          && !front.abort[v];
      early[v] = state_q[v] == STATE_IDLE && arrival_table && (arrival.vc == VC_W'(v))
          && front.empty[v] && !front.abort[v]
          && !(v == VC_CONTROL && cfg.cfg.vc0_hold && stamping);
    end
    request    = (want | early) & (~(want | early) + 1'b1);
    request_vc = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (request[v]) begin
        request_vc = VC_W'(v);
      end
    end
    request_early    = |(request & early);
    request_dest     = request_early ? arrival_logical.dest : logical[request_vc].dest;
    request_epoch    = request_early ? arrival_logical.epoch : logical[request_vc].epoch;
    request_misroute = request_early ? arrival_logical.misroute : logical[request_vc].misroute;
  end

  // The edge epoch is sampled in every request cycle. The table uses the
  // value of the granted cycle, and the same value is stored for stamping.
  assign lookup.req   = |(want | early);
  assign lookup.vc    = request_vc;
  assign lookup.dest  = request_dest;
  assign lookup.epoch = stamping ? cfg.cfg.active_epoch : request_epoch;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      issued[v]         = request[v] && lookup.gnt;
      confirmed[v]      = is_head[v] && !is_path[v] && !front.abort[v];
      response[v]       = lookup.rsp_valid && lookup.rsp_vc == VC_W'(v);
      final_response[v] = response[v] && !lookup.rsp_cancel;
    end
  end

  assign timeout.hold = {
    {(NUM_VCS - 1) {1'b0}},
    (state_q[VC_CONTROL] == STATE_IDLE && (held[VC_CONTROL] || path_wait[VC_CONTROL]))
        || (state_q[VC_CONTROL] == STATE_ROUTED && !valid_q[VC_CONTROL])
  };

  // ---------------------------------------------------------------------------
  // Port selection
  // ---------------------------------------------------------------------------

  route_entry_t [NUM_VCS-1:0]              choice_entry;
  logic         [NUM_VCS-1:0]              escape_next;
  logic         [NUM_VCS-1:0]              choice_ok;
  logic         [NUM_VCS-1:0][ PORT_W-1:0] choice_port;
  logic         [NUM_VCS-1:0][NUM_VCS-1:0] choice_mask;
  logic         [NUM_VCS-1:0]              choice_misroute;
  logic         [NUM_VCS-1:0]              closed;
  logic         [NUM_VCS-1:0]              withdraw;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_select
    logic [   PORT_W-1:0] fixed_target;
    logic [NUM_PORTS-1:0] group_live;
    logic                 fixed_ok;
    logic [   PORT_W-1:0] fixed_port;

    assign choice_entry[v] = (state_q[v] == STATE_LOOKUP) ? lookup.rsp_entry : entry_q[v];

    always_comb begin
      if (state_q[v] == STATE_LOOKUP) begin
        escape_next[v] = cfg.cfg.escape_wait == '0;
      end else begin
        escape_next[v] = escape_q[v] || (32'(wait_q[v]) + 1 >= 32'(cfg.cfg.escape_wait));
      end
    end

    // Link group substitute for the VC0 or escape port
    assign fixed_target = (v == VC_CONTROL) ? choice_entry[v].vc0_port
        : choice_entry[v].escape_port;

    always_comb begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        group_live[p] = cfg.port_live[p]
            && cfg.cfg.link_group[p] == cfg.cfg.link_group[fixed_target];
      end
    end

    // A VC0 head waits while its group is closed, and while another link of
    // its arrival group drains what it received
    assign closed[v] = (v == VC_CONTROL) && ((fixed_target != PORT_W'(MGMT_PORT)
        && cfg.vc0_closing[cfg.cfg.link_group[fixed_target]]) || cfg.vc0_inflow_hold[PORT]);

    assign withdraw[v] = closed[v] && valid_q[v] && !cfg.port_live[port_q[v]];

    assign fixed_ok   = cfg.port_live[fixed_target] || (|group_live);
    assign fixed_port = cfg.port_live[fixed_target] ? fixed_target : encode(lowest(group_live));

    if (v == VC_CONTROL || v == VC_ESCAPE) begin : g_fixed
      assign choice_ok[v]       = fixed_ok;
      assign choice_port[v]     = fixed_port;
      assign choice_mask[v]     = (v == VC_CONTROL) ? MASK_CONTROL : MASK_ESCAPE;
      assign choice_misroute[v] = 1'b0;
    end else begin : g_adaptive
      logic [NUM_PORTS-1:0] minimal_set;
      logic [NUM_PORTS-1:0] nonminimal_set;
      logic [NUM_PORTS-1:0] minimal_best;
      logic [NUM_PORTS-1:0] nonminimal_best;
      logic [TIMEOUT_W-1:0] waited;
      logic [   COST_W-1:0] wait_cost;
      logic [     COST_W:0] minimal_cost;
      logic [     COST_W:0] nonminimal_limit;
      logic                 take_nonminimal;
      logic                 to_escape;

      assign minimal_set = choice_entry[v].minimal & cfg.port_live & ~SELF;
      // A port listed in both sets is taken as minimal, so the wait term
      // never turns a minimal port into a misroute
      assign nonminimal_set = misroute_q[v] ? '0
          : (choice_entry[v].nonminimal & ~choice_entry[v].minimal & cfg.port_live & ~SELF);
      assign minimal_best = cheapest(minimal_set, order);
      assign nonminimal_best = cheapest(nonminimal_set, order);

      // The cost of a port counts flits already sent downstream, but not the
      // heads of this router queued for it. A waiting head therefore adds
      // one to its minimal cost for every four cycles it has waited.
      assign waited = (state_q[v] == STATE_LOOKUP) ? '0
          : ((wait_q[v] == WAIT_MAX) ? WAIT_MAX : wait_q[v] + 1'b1);
      assign wait_cost = (waited >> WAIT_SHIFT) > TIMEOUT_W'(COST_MAX) ? COST_MAX
          : COST_W'(waited >> WAIT_SHIFT);
      assign minimal_cost = (COST_W + 1)'(cost_of(minimal_best, cost)) + (COST_W + 1)'(wait_cost);
      assign nonminimal_limit = (COST_W + 1)'(cost_of(
          nonminimal_best, cost
      )) + (COST_W + 1)'(cfg.cfg.nonminimal_bias);
      assign take_nonminimal = (|nonminimal_set)
          && (!(|minimal_set) || minimal_cost > nonminimal_limit);
      assign to_escape = escape_next[v] || !(|(minimal_set | nonminimal_set));

      always_comb begin
        if (to_escape) begin
          choice_ok[v]       = fixed_ok;
          choice_port[v]     = fixed_port;
          choice_mask[v]     = MASK_ESCAPE;
          choice_misroute[v] = 1'b0;
        end else if (take_nonminimal) begin
          choice_ok[v]       = 1'b1;
          choice_port[v]     = encode(nonminimal_best);
          choice_mask[v]     = MASK_ADAPTIVE;
          choice_misroute[v] = 1'b1;
        end else begin
          choice_ok[v]       = 1'b1;
          choice_port[v]     = encode(minimal_best);
          choice_mask[v]     = MASK_ADAPTIVE;
          choice_misroute[v] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Discard
  // ---------------------------------------------------------------------------

  logic [NUM_VCS-1:0] dropping;
  logic [NUM_VCS-1:0] discard_sel;
  logic [VC_W-1:0]    discard_vc;
  logic [NUM_VCS-1:0] popped;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      dropping[v] = state_q[v] == STATE_DROP && !front.abort[v];
      popped[v]   = front.pop && front.pop_vc == VC_W'(v)
          && (state_q[v] == STATE_ROUTED || state_q[v] == STATE_ACKED);
    end
    discard_sel = dropping & (~dropping + 1'b1);
    discard_vc  = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (discard_sel[v]) begin
        discard_vc = VC_W'(v);
      end
    end
  end

  assign front.discard    = |dropping;
  assign front.discard_vc = discard_vc;

  // ---------------------------------------------------------------------------
  // State update
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      vc_d[v] = vc_q[v];

      case (state_q[v])
        STATE_IDLE: begin
          if (front.abort[v]) begin
            vc_d[v].state = STATE_IDLE;
          end else if (path_wait[v]) begin
            vc_d[v].state = STATE_IDLE;
          end else if (is_path[v]) begin
            vc_d[v].path = 1'b1;
            vc_d[v].by_table = 1'b0;
            vc_d[v].stamped = 1'b0;
            if (path_bad[v]) begin
              vc_d[v].state  = STATE_DROP;
              vc_d[v].reason = DROP_NO_PORT;
            end else begin
              vc_d[v].state = STATE_ROUTED;
              vc_d[v].valid = 1'b1;
              vc_d[v].port = path_port[v];
              vc_d[v].mask = NUM_VCS'(1) << v;
              vc_d[v].rewrite = '{strip: path[v].count != '0, default: 1'b0};
            end
          end else if (issued[v]) begin
            vc_d[v].state = STATE_LOOKUP;
            vc_d[v].path = 1'b0;
            vc_d[v].by_table = !early[v];
            vc_d[v].unconfirmed = early[v];
            vc_d[v].stamped = stamping;
            vc_d[v].epoch = lookup.epoch;
            vc_d[v].escape = 1'b0;
            vc_d[v].misroute = request_misroute;
            vc_d[v].wait_count = '0;
          end
        end

        // The response comes two cycles after the issue, so it is never
        // seen here. A cancelled lookup counts nothing.
        STATE_LOOKUP: if (unconfirmed_q[v]) begin
          vc_d[v].unconfirmed = 1'b0;
          if (confirmed[v]) begin
            vc_d[v].by_table = 1'b1;
          end else begin
            vc_d[v].state = STATE_FLUSH;
          end
        end else begin

          if (front.abort[v]) begin
            vc_d[v].state = final_response[v] ? STATE_IDLE : STATE_FLUSH;
          end else if (final_response[v]) begin
            vc_d[v].entry  = lookup.rsp_entry;
            vc_d[v].escape = escape_next[v];
            if (lookup.rsp_status == LOOKUP_RANGE) begin
              vc_d[v].state  = STATE_DROP;
              vc_d[v].reason = DROP_RANGE;
            end else if (lookup.rsp_status == LOOKUP_INVALID) begin
              vc_d[v].state  = STATE_DROP;
              vc_d[v].reason = DROP_INVALID;
            end else if (lookup.rsp_status == LOOKUP_UNCORRECT) begin
              vc_d[v].state  = STATE_DROP;
              vc_d[v].reason = DROP_UNCORRECT;
            end else if (closed[v]) begin
              vc_d[v].state = STATE_ROUTED;
              vc_d[v].valid = 1'b0;
              vc_d[v].port = choice_port[v];
              vc_d[v].mask = choice_mask[v];
              vc_d[v].rewrite = '{
                  strip: 1'b0,
                  set_misroute: 1'b0,
                  stamp: stamped_q[v],
                  epoch: epoch_q[v]
              };
            end else if (!choice_ok[v]) begin
              vc_d[v].state  = STATE_DROP;
              vc_d[v].reason = DROP_NO_PORT;
            end else begin
              vc_d[v].state = STATE_ROUTED;
              vc_d[v].valid = 1'b1;
              vc_d[v].port = choice_port[v];
              vc_d[v].mask = choice_mask[v];
              vc_d[v].rewrite = '{
                  strip: 1'b0,
                  set_misroute: choice_misroute[v],
                  stamp: stamped_q[v],
                  epoch: epoch_q[v]
              };
            end
          end
        end

        STATE_ROUTED: begin
          if (front.abort[v] || popped[v]) begin
            vc_d[v].state = STATE_IDLE;
            vc_d[v].valid = 1'b0;
          end else if (route.ack[v]) begin
            vc_d[v].state = STATE_ACKED;
            vc_d[v].valid = 1'b0;
          end else if (!path_q[v]) begin
            // Re-selected every cycle until the allocator takes it
            vc_d[v].escape = escape_next[v];
            if (wait_q[v] != WAIT_MAX) begin
              vc_d[v].wait_count = wait_q[v] + 1'b1;
            end
            // A VC0 head offered before its group closed keeps its port until
            // the group opens, because the allocator may already hold its
            // request. The offer is withdrawn if that port stops being live,
            // and the head then waits with its timer held.
            if (closed[v]) begin
              vc_d[v].valid = valid_q[v] && !withdraw[v];
            end else if (!choice_ok[v]) begin
              vc_d[v].state  = STATE_DROP;
              vc_d[v].reason = DROP_NO_PORT;
              vc_d[v].valid  = 1'b0;
            end else begin
              vc_d[v].valid = 1'b1;
              vc_d[v].port = choice_port[v];
              vc_d[v].mask = choice_mask[v];
              vc_d[v].rewrite.set_misroute = choice_misroute[v];
            end
          end
        end

        STATE_ACKED: begin
          if (front.abort[v] || popped[v]) begin
            vc_d[v].state = STATE_IDLE;
          end
        end

        STATE_DROP: begin
          if (front.abort[v] || discard_sel[v]) begin
            vc_d[v].state = STATE_IDLE;
          end
        end

        STATE_FLUSH: begin
          if (final_response[v]) begin
            vc_d[v].state = STATE_IDLE;
          end
        end

        default: begin
          vc_d[v].state = STATE_IDLE;
          vc_d[v].valid = 1'b0;
        end
      endcase
    end
  end

  // Group claim of the VC0 record, requested or acknowledged
  assign timeout.vc0_claim = (table_q[VC_CONTROL] || path_q[VC_CONTROL])
      && ((state_q[VC_CONTROL] == STATE_ROUTED && valid_q[VC_CONTROL])
      || state_q[VC_CONTROL] == STATE_ACKED);
  assign timeout.vc0_claim_port = port_q[VC_CONTROL];

  // An abort withdraws the route in its own cycle, because the head it
  // belonged to has already been removed from the buffer.
  assign route.valid   = valid_q & ~front.abort;
  assign route.port    = port_q;
  assign route.vc_mask = mask_q;
  assign route.rewrite = rewrite_q;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  // A packet dropped or aborted where it was stamped never entered the
  // fabric, so it counts neither as stamped nor as leaving. Elsewhere a
  // table-addressed packet leaves here when it is dropped or when its head
  // is aborted after the lookup was granted.
  localparam int unsigned EPOCHS = 2;
  localparam int unsigned BACKLOG_W = 3;
  localparam logic [BACKLOG_W-1:0] BACKLOG_MAX = '1;

  // Several VCs can be aborted in one cycle, so leave pulses wait in one
  // backlog counter per epoch and VC0 flag. At most one lookup is granted
  // every other cycle, so the backlog drains.
  logic          [ EPOCHS-1:0][1:0][BACKLOG_W-1:0] backlog_q;
  logic          [ EPOCHS-1:0][1:0][BACKLOG_W-1:0] backlog_d;
  logic                                            backlog_mismatch;
  logic                                            events_mismatch;
  logic          [ EPOCHS-1:0][1:0][BACKLOG_W+1:0] backlog_total;
  logic          [NUM_VCS-1:0]                     leaving;
  logic                                            leave_found;
  logic                                            leave_epoch;
  logic                                            leave_control;
  route_events_t                                   events_d;
  logic          [NUM_VCS-1:0]                     stamp_pop;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      leaving[v] = table_q[v] && !stamped_q[v]
          && (discard_sel[v] || (front.abort[v] && (state_q[v] == STATE_LOOKUP
          || state_q[v] == STATE_ROUTED || state_q[v] == STATE_ACKED
          || state_q[v] == STATE_DROP)));
    end
  end

  always_comb begin
    leave_found   = 1'b0;
    leave_epoch   = 1'b0;
    leave_control = 1'b0;
    for (int e = 0; e < EPOCHS; e++) begin
      for (int c = 0; c < 2; c++) begin
        backlog_total[e][c] = (BACKLOG_W + 2)'(backlog_q[e][c]);
        for (int v = 0; v < NUM_VCS; v++) begin
          if (leaving[v] && epoch_q[v] == 1'(e) && (v == VC_CONTROL) == (c == 1)) begin
            backlog_total[e][c] += 1'b1;
          end
        end
        if (!leave_found && backlog_total[e][c] != '0) begin
          leave_found   = 1'b1;
          leave_epoch   = 1'(e);
          leave_control = 1'(c);
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < EPOCHS; e++) begin
      for (int c = 0; c < 2; c++) begin
        logic [BACKLOG_W+1:0] remaining;
        remaining = backlog_total[e][c]
            - (BACKLOG_W + 2)'(leave_found && leave_epoch == 1'(e) && leave_control == 1'(c));
        backlog_d[e][c] = (remaining > (BACKLOG_W + 2)'(BACKLOG_MAX)) ? BACKLOG_MAX
            : BACKLOG_W'(remaining);
      end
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
      .mismatch(backlog_mismatch)
  );

  always_comb begin
    events_d  = '0;
    stamp_pop = popped & stamped_q & table_q;
    if (|dropping) begin
      events_d.drop_range         = reason_q[discard_vc] == DROP_RANGE;
      events_d.drop_invalid       = reason_q[discard_vc] == DROP_INVALID;
      events_d.drop_uncorrectable = reason_q[discard_vc] == DROP_UNCORRECT;
      events_d.drop_no_port       = reason_q[discard_vc] == DROP_NO_PORT;
    end
    events_d.leave       = leave_found;
    events_d.leave_epoch = leave_epoch;
    events_d.leave_vc0   = leave_control;
    if (|stamp_pop) begin
      events_d.stamp       = 1'b1;
      events_d.stamp_epoch = epoch_q[front.pop_vc];
      events_d.stamp_vc0   = front.pop_vc == VC_W'(VC_CONTROL);
    end
  end

  // The epoch counters are voted, so their event pulses are voted too
  hmk_tmr_reg #(
      .WIDTH      ($bits(route_events_t)),
      .RESET_VALUE('0)
  ) u_events (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (events_d),
      .q       (events),
      .mismatch(events_mismatch)
  );

  assign upset_corrected = (|vc_mismatch) || backlog_mismatch || events_mismatch;

endmodule
