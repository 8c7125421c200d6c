// =============================================================================
// hmk_switch.sv
// Switch core of the small build
// =============================================================================

module hmk_switch (
    input  logic                    clk,
    input  logic                    rst_n,
           hmk_front_if.switch_side front         [hmk_pkg::NUM_PORTS],
           hmk_route_if.alloc       route         [hmk_pkg::NUM_PORTS],
           hmk_outcredit_if.alloc   credit        [hmk_pkg::NUM_PORTS],
           hmk_xbar_if.xbar         out           [hmk_pkg::NUM_PORTS],
           hmk_cfg_if.unit          cfg,
    output logic [hmk_pkg::NUM_PORTS-1:0] vc0_owned,
    output logic                    vote_corrected
);

  import hmk_pkg::*;

  localparam int unsigned REQUESTERS = NUM_PORTS * NUM_VCS;
  localparam int unsigned REQUESTER_W = $clog2(REQUESTERS);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------

  logic       [ NUM_PORTS-1:0][   NUM_VCS-1:0]                  front_valid;
  logic       [ NUM_PORTS-1:0][   NUM_VCS-1:0]                  front_next_valid;
  flit_word_t [ NUM_PORTS-1:0][   NUM_VCS-1:0]                  front_word;
  logic       [ NUM_PORTS-1:0][   NUM_VCS-1:0][    INDEX_W-1:0] front_index;
  logic       [ NUM_PORTS-1:0][   NUM_VCS-1:0]                  front_abort;
  logic       [ NUM_PORTS-1:0][   NUM_VCS-1:0]                  route_valid;
  logic       [ NUM_PORTS-1:0][   NUM_VCS-1:0][     PORT_W-1:0] route_port;
  logic       [ NUM_PORTS-1:0][   NUM_VCS-1:0][    NUM_VCS-1:0] route_mask;
  rewrite_t   [ NUM_PORTS-1:0][   NUM_VCS-1:0]                  route_rewrite;
  logic       [ NUM_PORTS-1:0][   NUM_VCS-1:0]                  available;
  logic       [ NUM_PORTS-1:0]                                  dead;

  logic       [REQUESTERS-1:0]                                  allocated;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [REQUESTERS-1:0][    PORT_W-1:0]                  allocated_port;
  logic       [REQUESTERS-1:0][      VC_W-1:0]                  allocated_vc;
  logic       [REQUESTERS-1:0][   NUM_VCS-1:0]                  request_mask;
  logic       [REQUESTERS-1:0]                                  request_abort;
  logic       [ NUM_PORTS-1:0][REQUESTERS-1:0]                  va_request;
  logic       [ NUM_PORTS-1:0][REQUESTERS-1:0]                  va_eligible_port;
  logic       [ NUM_PORTS-1:0][REQUESTERS-1:0]                  va_grant_port;
  logic       [ NUM_PORTS-1:0][REQUESTERS-1:0][       VC_W-1:0] va_grant_vc_port;
  logic       [ NUM_PORTS-1:0][   NUM_VCS-1:0]                  va_busy;
  logic       [ NUM_PORTS-1:0][   NUM_VCS-1:0][REQUESTER_W-1:0] va_owner;
  logic       [ NUM_PORTS-1:0][   NUM_VCS-1:0]                  va_next_valid;
  logic       [ NUM_PORTS-1:0][   NUM_VCS-1:0][REQUESTER_W-1:0] va_next_owner;
  logic       [ NUM_PORTS-1:0][REQUESTERS-1:0]                  va_active_port;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [REQUESTERS-1:0]                                  va_eligible;
  logic       [REQUESTERS-1:0]                                  va_grant;
  logic       [REQUESTERS-1:0][      VC_W-1:0]                  va_grant_vc;
  logic       [REQUESTERS-1:0]                                  va_active;
  logic       [ NUM_PORTS-1:0]                                  va_corrected;
  logic                                                         swalloc_corrected;
  logic                                                         xbar_corrected;

  logic       [ NUM_PORTS-1:0]                                  pop;
  logic       [ NUM_PORTS-1:0][      VC_W-1:0]                  pop_vc;
  logic       [ NUM_PORTS-1:0]                                  spend;
  logic       [ NUM_PORTS-1:0]                                  release_valid;
  logic       [ NUM_PORTS-1:0][      VC_W-1:0]                  release_vc;
  logic       [REQUESTERS-1:0]                                  acknowledge;
  logic       [REQUESTERS-1:0]                                  granted;
  logic       [REQUESTERS-1:0]                                  ended;
  logic       [ NUM_PORTS-1:0][      VC_W-1:0]                  grant_vc;
  logic       [ NUM_PORTS-1:0][ NUM_PORTS-1:0]                  select;
  logic       [ NUM_PORTS-1:0]                                  coming;
  xbar_word_t [ NUM_PORTS-1:0]                                  launch_word;
  logic       [ NUM_PORTS-1:0]                                  out_valid;
  logic       [ NUM_PORTS-1:0]                                  out_paid;
  xbar_word_t [ NUM_PORTS-1:0]                                  out_word;

  // ---------------------------------------------------------------------------
  // Interface unpacking
  // ---------------------------------------------------------------------------

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign front_valid[p]      = front[p].valid;
    assign front_next_valid[p] = front[p].next_valid;
    assign front_word[p]       = front[p].word;
    assign front_index[p]      = front[p].index;
    assign front_abort[p]      = front[p].abort;
    assign front[p].pop        = pop[p];
    assign front[p].pop_vc     = pop_vc[p];
    assign front[p].granted    = '0;

    assign route_valid[p]      = route[p].valid;
    assign route_port[p]       = route[p].port;
    assign route_mask[p]       = route[p].vc_mask;
    assign route_rewrite[p]    = route[p].rewrite;
    assign route[p].ack        = acknowledge[p*NUM_VCS+:NUM_VCS];

    assign available[p]           = credit[p].available;
    assign dead[p]                = credit[p].dead;
    assign credit[p].spend        = spend[p];
    assign credit[p].spend_vc     = grant_vc[p];
    assign credit[p].give_back    = 1'b0;
    assign credit[p].give_back_vc = '0;

    assign out[p].valid        = out_valid[p];
    assign out[p].word         = out_word[p];
    assign out[p].coming       = coming[p];
    assign out[p].paid         = out_paid[p];
  end

  // ---------------------------------------------------------------------------
  // VC allocation
  // ---------------------------------------------------------------------------

  // A grant that the switch allocator does not acknowledge, because the
  // route it was made for was dropped or withdrawn in the grant cycle, is
  // dropped by the VC allocator like an abort. The requester owns no other
  // VC then, so nothing else is released.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        request_mask[p*NUM_VCS+v]  = route_mask[p][v];
        request_abort[p*NUM_VCS+v] = (front_abort[p][v] && !ended[p*NUM_VCS+v])
            || (granted[p*NUM_VCS+v] && !acknowledge[p*NUM_VCS+v]);
      end
    end
  end

  // The route unit routes waiting heads again on the live bits of this
  // cycle, so the requests are masked with the same bits. The allocator
  // itself offers VCs from the live bit of the previous cycle.
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_request
    always_comb begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          va_request[o][p*NUM_VCS+v] = route_valid[p][v] && !allocated[p*NUM_VCS+v]
              && !granted[p*NUM_VCS+v] && (route_port[p][v] == PORT_W'(o))
              && cfg.port_live[o] && !cfg.port_dead[o];
        end
      end
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_vcalloc
    hmk_vcalloc #(
        .PORT      (o),
        .NUM_INPUTS(NUM_PORTS),
        .STAGED    (1'b1)
    ) u_vcalloc (
        .clk          (clk),
        .rst_n        (rst_n),
        .request      (va_request[o]),
        .vc_mask      (request_mask),
        .abort        (request_abort),
        .abort_vc     ('0),
        .available    (available[o]),
        .live         (cfg.port_live[o]),
        .release_valid(release_valid[o]),
        .release_vc   (release_vc[o]),
        .eligible     (va_eligible_port[o]),
        .grant        (va_grant_port[o]),
        .grant_vc     (va_grant_vc_port[o]),
        .busy         (va_busy[o]),
        .owner        (va_owner[o]),
        .next_valid   (va_next_valid[o]),
        .next_owner   (va_next_owner[o]),
        .active       (va_active_port[o]),
        .corrected    (va_corrected[o])
    );
  end

  // Output VC0 owned, for the link group rule
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_owned
    assign vc0_owned[o] = va_busy[o][VC_CONTROL];
  end

  // Each requester asks one output port and owns at most one output VC, so
  // the per-port results merge by OR
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_merge
    always_comb begin
      va_eligible[r] = 1'b0;
      va_grant[r]    = 1'b0;
      va_grant_vc[r] = '0;
      va_active[r]   = 1'b0;
      for (int o = 0; o < NUM_PORTS; o++) begin
        va_active[r] |= va_active_port[o][r];
        va_eligible[r] |= va_eligible_port[o][r];
        va_grant[r] |= va_grant_port[o][r];
        va_grant_vc[r] |= va_grant_vc_port[o][r] & {VC_W{va_grant_port[o][r]}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Switch allocation
  // ---------------------------------------------------------------------------

  hmk_swalloc #(
      .NUM_INPUTS (NUM_PORTS),
      .NUM_OUTPUTS(NUM_PORTS)
  ) u_swalloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .front_valid     (front_valid),
      .front_next_valid(front_next_valid),
      .front_word      (front_word),
      .front_index     (front_index),
      .front_abort     (front_abort),
      .escape_hold     ('0),
      .route_valid     (route_valid),
      .route_port      (route_port),
      .route_mask      (route_mask),
      .route_rewrite   (route_rewrite),
      .va_eligible     (va_eligible),
      .va_grant        (va_grant),
      .va_grant_vc     (va_grant_vc),
      .va_active       (va_active),
      .available       (available),
      .dead            (dead),
      .granted         (granted),
      .acknowledge     (acknowledge),
      .ended           (ended),
      .allocated       (allocated),
      .allocated_port  (allocated_port),
      .allocated_vc    (allocated_vc),
      .pop             (pop),
      .pop_vc          (pop_vc),
      .spend           (spend),
      .grant_vc        (grant_vc),
      .select          (select),
      .release_valid   (release_valid),
      .release_vc      (release_vc),
      .launch_word     (launch_word),
      .corrected       (swalloc_corrected)
  );

  // ---------------------------------------------------------------------------
  // Crossbar
  // ---------------------------------------------------------------------------

  hmk_xbar #(
      .NUM_INPUTS (NUM_PORTS),
      .NUM_OUTPUTS(NUM_PORTS)
  ) u_xbar (
      .clk        (clk),
      .rst_n      (rst_n),
      .launch_word(launch_word),
      .select     (select),
      .spend      (spend),
      .coming     (coming),
      .out_valid  (out_valid),
      .out_word   (out_word),
      .out_paid   (out_paid),
      .corrected  (xbar_corrected)
  );

  // ---------------------------------------------------------------------------
  // Repaired copies
  // ---------------------------------------------------------------------------

  assign vote_corrected = (|va_corrected) || swalloc_corrected || xbar_corrected;

endmodule
