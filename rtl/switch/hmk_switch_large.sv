// =============================================================================
// hmk_switch_large.sv
// Switch core of the large build
// =============================================================================

module hmk_switch_large
  import hmk_pkg::*;
#(
    localparam int unsigned LANES = 2
) (
    input logic                    clk,
    input logic                    rst_n,
          hmk_front_if.switch_side front [NUM_PORTS],
          hmk_route_if.alloc       route [NUM_PORTS],
          hmk_outcredit_if.alloc   credit[NUM_PORTS],
          hmk_xbar_if.xbar         out   [NUM_PORTS],
          hmk_cfg_if.unit          cfg,
    output logic [NUM_PORTS-1:0]   vc0_owned,
    output logic                   vote_corrected
);

  // The active output of the VC allocator is not used in this build
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned REQUESTERS = NUM_PORTS * NUM_VCS;
  localparam int unsigned REQUESTER_W = $clog2(REQUESTERS);

  logic [NUM_PORTS-1:0][LANES-1:0] room;
  localparam int unsigned NUM_COLUMNS = NUM_PORTS / GROUP_SIZE;
  localparam int unsigned COLUMN_W = (NUM_COLUMNS > 1) ? $clog2(NUM_COLUMNS) : 1;
  localparam int unsigned LOCAL_W = $clog2(GROUP_SIZE);
  localparam int unsigned BUFFER_DEPTH = 4;
  localparam int unsigned SLOT_COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam int unsigned UPPER_W = XBAR_BITS - FLIT_BITS;

  if (XBAR_CHECK_W != FLIT_CHECK_W) begin : g_check_width
    $error("hmk_switch_large: crossbar check bits are formed by linearity and need equal widths");
  end

  typedef struct packed {
    logic               valid;
    logic [PORT_W-1:0]  port;
    logic [NUM_VCS-1:0] vc_mask;
    rewrite_t           rewrite;
  } request_t;

  typedef struct packed {
    logic              allocated;
    logic [PORT_W-1:0] port;
    logic [VC_W-1:0]   vc;
    logic              strict;
    rewrite_t          rewrite;
  } record_t;

  typedef struct packed {
    logic              valid;
    logic [VC_W-1:0]   in_vc;
    logic [PORT_W-1:0] port;
    logic [VC_W-1:0]   out_vc;
    logic              first;
    logic              last;
    logic              error;
  } sideband_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------

  logic [NUM_PORTS-1:0][NUM_VCS-1:0] front_valid;
  flit_word_t [NUM_PORTS-1:0][NUM_VCS-1:0] front_word;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][INDEX_W-1:0] front_index;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] front_abort;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] route_valid;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][PORT_W-1:0] route_port;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_VCS-1:0] route_mask;
  rewrite_t [NUM_PORTS-1:0][NUM_VCS-1:0] route_rewrite;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] available;
  logic [NUM_PORTS-1:0] dead;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] route_valid_q;
  kind_e [NUM_PORTS-1:0][NUM_VCS-1:0] kind;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] is_start;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] is_end;

  request_t [REQUESTERS-1:0] request_d;
  request_t [REQUESTERS-1:0] request_q;
  logic [REQUESTERS-1:0][NUM_VCS-1:0] request_mask;
  logic [REQUESTERS-1:0] request_abort;
  logic [NUM_PORTS-1:0][REQUESTERS-1:0] va_request;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0][REQUESTERS-1:0] va_eligible_port;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0][REQUESTERS-1:0] va_grant_port;
  logic [NUM_PORTS-1:0][REQUESTERS-1:0][VC_W-1:0] va_grant_vc_port;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] va_busy;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][REQUESTER_W-1:0] va_owner;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] va_next_valid;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][REQUESTER_W-1:0] va_next;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][PORT_W-1:0] va_owner_port;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][PORT_W-1:0] va_next_port;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] grant_credit;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] banked;
  logic [NUM_PORTS-1:0][REQUESTERS-1:0] allocation_abort;
  logic [REQUESTERS-1:0][VC_W-1:0] allocation_vc;
  logic [REQUESTERS-1:0] va_grant;
  logic [REQUESTERS-1:0][VC_W-1:0] va_grant_vc;

  record_t [NUM_PORTS-1:0][NUM_VCS-1:0] record_q;
  record_t [NUM_PORTS-1:0][NUM_VCS-1:0] record_next;

  logic [NUM_PORTS-1:0][NUM_COLUMNS-1:0][NUM_VCS-1:0][SLOT_COUNT_W-1:0] slots_q;
  logic [NUM_PORTS-1:0][NUM_COLUMNS-1:0][NUM_VCS-1:0][SLOT_COUNT_W-1:0] slots_next;
  logic [NUM_PORTS-1:0][NUM_COLUMNS-1:0][NUM_VCS-1:0] slot_free;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][COLUMN_W-1:0] column;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][VC_W-1:0] buffer;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][SLOT_COUNT_W-1:0] target_slots;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] target_dead;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][COLUMN_W-1:0] request_column;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] request_strict;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] request_open;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] request_ready;
  logic [NUM_PORTS-1:0][NUM_COLUMNS-1:0][NUM_VCS-1:0] buffer_empty;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] claim_grant;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][COLUMN_W-1:0] claim_grant_column;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] claim_drop;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] input_request;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] input_tier;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] input_pick;
  logic [NUM_PORTS-1:0] pop;
  logic [NUM_PORTS-1:0][VC_W-1:0] pop_vc;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] granted;

  sideband_t [NUM_PORTS-1:0] launch_d;
  sideband_t [NUM_PORTS-1:0] launch_q;
  xbar_word_t [NUM_PORTS-1:0] launch_word_d;
  xbar_word_t [NUM_PORTS-1:0] launch_word_q;
  logic [NUM_PORTS-1:0] launch_valid;
  logic [NUM_PORTS-1:0][VC_W-1:0] launch_in_vc;
  logic [NUM_PORTS-1:0][PORT_W-1:0] launch_port;
  logic [NUM_PORTS-1:0][VC_W-1:0] launch_out_vc;
  logic [NUM_PORTS-1:0] launch_start;
  logic [NUM_PORTS-1:0] launch_end;
  logic [NUM_PORTS-1:0] launch_error;

  logic [NUM_PORTS-1:0] spend;
  logic [NUM_PORTS-1:0][VC_W-1:0] spend_vc;
  logic [NUM_PORTS-1:0] give_back;
  logic [NUM_PORTS-1:0][VC_W-1:0] give_back_vc;
  logic [NUM_PORTS-1:0] coming;
  logic [NUM_PORTS-1:0] out_valid;
  xbar_word_t [NUM_PORTS-1:0] out_word;
  logic [NUM_PORTS-1:0] out_paid;
  logic [NUM_PORTS-1:0] release_valid;
  logic [NUM_PORTS-1:0][VC_W-1:0] release_vc;

  logic [NUM_PORTS-1:0] request_mismatch;
  logic [NUM_PORTS-1:0] va_corrected;
  logic [NUM_PORTS-1:0] record_mismatch;
  logic [NUM_PORTS-1:0] claim_corrected;
  logic [NUM_PORTS-1:0] slots_mismatch;
  logic launch_mismatch;
  logic xbar_corrected;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [REQUESTERS-1:0] allocated;
  logic [REQUESTERS-1:0][PORT_W-1:0] allocated_port;
  logic [REQUESTERS-1:0][VC_W-1:0] allocated_vc;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        allocated[p*NUM_VCS+v]      = record_q[p][v].allocated;
        allocated_port[p*NUM_VCS+v] = record_q[p][v].port;
        allocated_vc[p*NUM_VCS+v]   = record_q[p][v].vc;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interface unpacking
  // ---------------------------------------------------------------------------

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign front_valid[p]         = front[p].valid;
    assign front_word[p]          = front[p].word;
    assign front_index[p]         = front[p].index;
    assign front_abort[p]         = front[p].abort;
    assign front[p].pop           = pop[p];
    assign front[p].pop_vc        = pop_vc[p];
    assign front[p].granted       = granted[p];

    assign route_valid[p]         = route[p].valid;
    assign route_port[p]          = route[p].port;
    assign route_mask[p]          = route[p].vc_mask;
    assign route_rewrite[p]       = route[p].rewrite;
    assign route[p].ack           = va_grant[p*NUM_VCS+:NUM_VCS];

    assign available[p]           = credit[p].available;
    assign dead[p]                = credit[p].dead;
    assign credit[p].spend        = spend[p];
    assign credit[p].spend_vc     = spend_vc[p];
    assign credit[p].give_back    = give_back[p];
    assign credit[p].give_back_vc = give_back_vc[p];

    assign room[p]                = credit[p].room;

    assign out[p].valid           = out_valid[p];
    assign out[p].word            = out_word[p];
    assign out[p].coming          = coming[p];
`ifdef HMK_LARGE
    assign out[p].paid            = out_paid[p];
`endif
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        kind[p][v] = front_word[p][v].flit.kind;
        is_start[p][v] = (kind[p][v] == KIND_HEAD) || (kind[p][v] == KIND_SINGLE);
        is_end[p][v]   = (kind[p][v] == KIND_TAIL) || (kind[p][v] == KIND_SINGLE)
            || (kind[p][v] == KIND_ERROR);
      end
    end
  end

  // ===========================================================================
  // VC allocation
  // ===========================================================================

  // Control packets use buffer 0 and escape packets buffer 1, whatever
  // their input VC, so an escape packet from VC2 or VC3 never waits behind
  // the adaptive packet ahead of it in its input VC.
  function automatic logic [VC_W-1:0] strict_buffer(input int unsigned vc);
    return (vc == VC_CONTROL) ? VC_W'(VC_CONTROL) : VC_W'(VC_ESCAPE);
  endfunction

  // A head that asks for VC0 or VC1 does so only when its buffer is empty
  // and no other packet of the port has claimed it, so a control or escape
  // packet never holds an output VC while it waits behind another packet
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        request_column[p][v] = COLUMN_W'(route_port[p][v] >> LOCAL_W);
        request_strict[p][v] = (v == VC_CONTROL) || route_mask[p][v][VC_ESCAPE];
        request_open[p][v] = route_valid[p][v] && front_valid[p][v] && is_start[p][v]
            && !front_abort[p][v] && !record_q[p][v].allocated && !va_grant[p*NUM_VCS+v];
      end
      for (int c = 0; c < NUM_COLUMNS; c++) begin
        for (int b = 0; b < NUM_VCS; b++) begin
          buffer_empty[p][c][b] = slots_q[p][c][b] == SLOT_COUNT_W'(BUFFER_DEPTH);
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        granted[p][v] = record_q[p][v].allocated;
      end
    end
  end

  // The request is registered with its port, so a route that changes while
  // the head waits is picked up one cycle later and never mixes two choices
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        request_d[p*NUM_VCS+v].valid = request_open[p][v]
            && (!request_strict[p][v] || request_ready[p][v]);
        request_d[p*NUM_VCS+v].port = route_port[p][v];
        request_d[p*NUM_VCS+v].vc_mask = route_mask[p][v];
        request_d[p*NUM_VCS+v].rewrite = route_rewrite[p][v];
      end
    end
  end

  // Allocator inputs come from the registered requests and records only
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        request_mask[p*NUM_VCS+v] = request_q[p*NUM_VCS+v].vc_mask;
        request_abort[p*NUM_VCS+v] = front_abort[p][v];
        allocation_vc[p*NUM_VCS+v] = record_q[p][v].vc;
      end
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_allocation_abort
    always_comb begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          allocation_abort[o][p*NUM_VCS+v] = front_abort[p][v] && record_q[p][v].allocated
              && (record_q[p][v].port == PORT_W'(o));
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_request
    hmk_tmr_reg #(
        .WIDTH      (NUM_VCS * $bits(request_t)),
        .RESET_VALUE('0)
    ) u_request (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (1'b1),
        .d       (request_d[p*NUM_VCS+:NUM_VCS]),
        .q       (request_q[p*NUM_VCS+:NUM_VCS]),
        .mismatch(request_mismatch[p])
    );
  end

  // The route unit may have dropped or withdrawn the head since the request
  // was registered, and it routes waiting heads again on the live bits of
  // this cycle. A registered request is therefore granted only while its
  // route is still offered and its port is live now.
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_vcalloc
    always_comb begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          va_request[o][p*NUM_VCS+v] = request_q[p*NUM_VCS+v].valid
              && (request_q[p*NUM_VCS+v].port == PORT_W'(o)) && !record_q[p][v].allocated
              && route_valid[p][v] && !request_abort[p*NUM_VCS+v]
              && cfg.port_live[o] && !cfg.port_dead[o];
        end
      end
    end

    // A credit banked at the assigner serves a new owner's first flit as
    // well as one in hmk_outq, and a VC whose credits sit there idle could
    // otherwise never be given out again once the pool is empty.
    assign grant_credit[o] = available[o] | banked[o];

    // The abort of an input VC reaches the allocator only while that VC holds
    // an allocation there, and it names the VC of the allocation. A packet
    // whose head has left is never aborted, so an abort after its record
    // cleared belongs to the packet behind it, which may hold a VC of
    // another port or another VC of this one, and it must not release or
    // empty the slot of the packet still in the crossbar.
    //
    // PORT is left at its default. The allocator reads it only in an
    // elaboration check, and one module then serves every output in synthesis.
    hmk_vcalloc #(
        .NUM_INPUTS (NUM_PORTS),
        .NEXT_OWNER (1'b1),
        .ABORT_BY_VC(1'b1)
    ) u_vcalloc (
        .clk          (clk),
        .rst_n        (rst_n),
        .request      (va_request[o]),
        .vc_mask      (request_mask),
        .abort        (allocation_abort[o]),
        .abort_vc     (allocation_vc),
        .available    (grant_credit[o]),
        .live         (cfg.port_live[o]),
        .release_valid(release_valid[o]),
        .release_vc   (release_vc[o]),
        .eligible     (va_eligible_port[o]),
        .grant        (va_grant_port[o]),
        .grant_vc     (va_grant_vc_port[o]),
        .busy         (va_busy[o]),
        .owner        (va_owner[o]),
        .next_valid   (va_next_valid[o]),
        .next_owner   (va_next[o]),
        .active       (),
        .corrected    (va_corrected[o])
    );

    assign vc0_owned[o] = va_busy[o][VC_CONTROL];

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_owner
      assign va_owner_port[o][v] = PORT_W'(va_owner[o][v] >> VC_W);
      assign va_next_port[o][v]  = PORT_W'(va_next[o][v] >> VC_W);
    end
  end

  // Each requester asks one output port, so the per-port results merge by OR
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_merge
    always_comb begin
      va_grant[r]    = 1'b0;
      va_grant_vc[r] = '0;
      for (int o = 0; o < NUM_PORTS; o++) begin
        va_grant[r] |= va_grant_port[o][r];
        va_grant_vc[r] |= va_grant_vc_port[o][r] & {VC_W{va_grant_port[o][r]}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation records
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        record_next[p][v] = record_q[p][v];
        if (va_grant[p*NUM_VCS+v]) begin
          record_next[p][v].allocated = 1'b1;
          record_next[p][v].port = request_q[p*NUM_VCS+v].port;
          record_next[p][v].vc = va_grant_vc[p*NUM_VCS+v];
          record_next[p][v].strict    = (va_grant_vc[p*NUM_VCS+v] == VC_W'(VC_ESCAPE))
              || (v == VC_CONTROL);
          record_next[p][v].rewrite = request_q[p*NUM_VCS+v].rewrite;
        end
        if ((pop[p] && (pop_vc[p] == VC_W'(v)) && is_end[p][v]) || front_abort[p][v]) begin
          record_next[p][v].allocated = 1'b0;
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_record
    hmk_tmr_reg #(
        .WIDTH      (NUM_VCS * $bits(record_t)),
        .RESET_VALUE('0)
    ) u_record (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (1'b1),
        .d       (record_next[p]),
        .q       (record_q[p]),
        .mismatch(record_mismatch[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Claims on the control and escape buffers
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        claim_grant[p][v] = va_grant[p*NUM_VCS+v] && record_next[p][v].strict;
        claim_grant_column[p][v] = COLUMN_W'(request_q[p*NUM_VCS+v].port >> LOCAL_W);
        claim_drop[p][v] = record_q[p][v].allocated && record_q[p][v].strict
            && !record_next[p][v].allocated;
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_claim
    hmk_buffer_claim #(
        .NUM_COLUMNS(NUM_COLUMNS)
    ) u_claim (
        .clk          (clk),
        .rst_n        (rst_n),
        .asking       (request_open[p] & request_strict[p]),
        .asking_column(request_column[p]),
        .empty        (buffer_empty[p]),
        .grant        (claim_grant[p]),
        .grant_column (claim_grant_column[p]),
        .drop         (claim_drop[p]),
        .drop_column  (column[p]),
        .ready        (request_ready[p]),
        .corrected    (claim_corrected[p])
    );
  end

  // ===========================================================================
  // Input stage
  // ===========================================================================

  // A packet reaches the front of its VC when its route first becomes valid
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      route_valid_q <= '0;
    end else begin
      route_valid_q <= route_valid;
    end
  end

  // Nothing but an error end mark is launched toward a dead port, so the
  // rest of a committed packet waits at its input for the link or its
  // packet timer. Flits already past the input drain through the subswitch.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        column[p][v] = COLUMN_W'(record_q[p][v].port >> LOCAL_W);
        buffer[p][v] = record_q[p][v].strict ? strict_buffer(v) : VC_W'(v);
        target_slots[p][v] = slots_q[p][column[p][v]][buffer[p][v]];
        target_dead[p][v] = dead[record_q[p][v].port] && (kind[p][v] != KIND_ERROR);
        input_request[p][v] = front_valid[p][v] && record_q[p][v].allocated
            && !front_abort[p][v] && (target_slots[p][v] != '0) && !target_dead[p][v];
      end
      input_tier[p] = input_request[p][VC_CONTROL] ? NUM_VCS'(1 << VC_CONTROL) : input_request[p];
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_input
    hmk_age_arb #(
        .N(NUM_VCS)
    ) u_age (
        .clk   (clk),
        .rst_n (rst_n),
        .arrive(route_valid[p] & ~route_valid_q[p]),
        .req   (input_tier[p]),
        .gnt   (input_pick[p])
    );
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      pop[p]    = |input_pick[p];
      pop_vc[p] = '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (input_pick[p][v]) begin
          pop_vc[p] = VC_W'(v);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Subswitch buffer credits
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_COLUMNS; c++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          slots_next[p][c][v] = slots_q[p][c][v] + SLOT_COUNT_W'(slot_free[p][c][v])
              - SLOT_COUNT_W'(pop[p] && (column[p][pop_vc[p]] == COLUMN_W'(c))
                              && (buffer[p][pop_vc[p]] == VC_W'(v)));
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_slots
    hmk_tmr_reg #(
        .WIDTH      (NUM_COLUMNS * NUM_VCS * SLOT_COUNT_W),
        .RESET_VALUE({(NUM_COLUMNS * NUM_VCS) {SLOT_COUNT_W'(BUFFER_DEPTH)}})
    ) u_slots (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (1'b1),
        .d       (slots_next[p]),
        .q       (slots_q[p]),
        .mismatch(slots_mismatch[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Launch registers
  // ---------------------------------------------------------------------------

  // The check bits follow from the staging code by linearity, and only the
  // fields above the flit are encoded here
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_launch
    xbar_flit_t                    fields;
    logic       [     UPPER_W-1:0] upper;
    logic       [XBAR_CHECK_W-1:0] upper_check;

    always_comb begin
      fields.rewrite = is_start[p][pop_vc[p]] ? record_q[p][pop_vc[p]].rewrite : '0;
      fields.vc      = record_q[p][pop_vc[p]].vc;
      fields.port    = record_q[p][pop_vc[p]].port;
      fields.index   = front_index[p][pop_vc[p]];
      fields.flit    = front_word[p][pop_vc[p]].flit;
      upper          = fields[XBAR_BITS-1:FLIT_BITS];
    end

    hmk_secded_enc #(
        .DATA_W (XBAR_BITS),
        .CHECK_W(XBAR_CHECK_W)
    ) u_enc (
        .data ({upper, {FLIT_BITS{1'b0}}}),
        .check(upper_check)
    );

    assign launch_word_d[p].flit  = fields;
    assign launch_word_d[p].check = upper_check ^ front_word[p][pop_vc[p]].check;

    assign launch_d[p].valid      = pop[p];
    assign launch_d[p].in_vc      = buffer[p][pop_vc[p]];
    assign launch_d[p].port       = fields.port;
    assign launch_d[p].out_vc     = fields.vc;
    assign launch_d[p].first      = is_start[p][pop_vc[p]];
    assign launch_d[p].last       = is_end[p][pop_vc[p]];
    assign launch_d[p].error      = kind[p][pop_vc[p]] == KIND_ERROR;
  end

  hmk_tmr_reg #(
      .WIDTH      ($bits(launch_q)),
      .RESET_VALUE('0)
  ) u_launch (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (launch_d),
      .q       (launch_q),
      .mismatch(launch_mismatch)
  );

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (pop[p]) begin
        launch_word_q[p] <= launch_word_d[p];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      launch_valid[p]  = launch_q[p].valid;
      launch_in_vc[p]  = launch_q[p].in_vc;
      launch_port[p]   = launch_q[p].port;
      launch_out_vc[p] = launch_q[p].out_vc;
      launch_start[p]  = launch_q[p].first;
      launch_end[p]    = launch_q[p].last;
      launch_error[p]  = launch_q[p].error;
    end
  end

  // ===========================================================================
  // Hierarchical crossbar
  // ===========================================================================

  hmk_xbar_hier u_xbar (
      .clk          (clk),
      .rst_n        (rst_n),
      .launch_valid (launch_valid),
      .launch_word  (launch_word_q),
      .launch_in_vc (launch_in_vc),
      .launch_port  (launch_port),
      .launch_out_vc(launch_out_vc),
      .launch_start (launch_start),
      .launch_end   (launch_end),
      .launch_error (launch_error),
      .slot_free    (slot_free),
      .available    (available),
      .dead         (dead),
      .room         (room),
      .spend        (spend),
      .spend_vc     (spend_vc),
      .banked       (banked),
      .give_back    (give_back),
      .give_back_vc (give_back_vc),
      .vc_busy      (va_busy),
      .vc_owner     (va_owner_port),
      .vc_next_valid(va_next_valid),
      .vc_next      (va_next_port),
      .coming       (coming),
      .out_valid    (out_valid),
      .out_word     (out_word),
      .out_paid     (out_paid),
      .release_valid(release_valid),
      .release_vc   (release_vc),
      .corrected    (xbar_corrected)
  );

  // ===========================================================================
  // Repaired copies
  // ===========================================================================

  assign vote_corrected = (|request_mismatch) || (|va_corrected) || (|record_mismatch)
      || (|claim_corrected) || (|slots_mismatch) || launch_mismatch || xbar_corrected;

endmodule
