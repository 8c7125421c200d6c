// =============================================================================
// hmk_swalloc.sv
// Speculative separable switch allocator
// =============================================================================

module hmk_swalloc #(
    parameter  int unsigned NUM_INPUTS  = hmk_pkg::NUM_PORTS,
    parameter  int unsigned NUM_OUTPUTS = hmk_pkg::NUM_PORTS,
    localparam int unsigned OUTPUT_W    = (NUM_OUTPUTS > 1) ? $clog2(NUM_OUTPUTS) : 1,
    localparam int unsigned REQUESTERS  = NUM_INPUTS * hmk_pkg::NUM_VCS
) (
    input logic clk,
    input logic rst_n,
    // Input VC fronts
    input logic [NUM_INPUTS-1:0][hmk_pkg::NUM_VCS-1:0] front_valid,
    input logic [NUM_INPUTS-1:0][hmk_pkg::NUM_VCS-1:0] front_next_valid,
    input hmk_pkg::flit_word_t [NUM_INPUTS-1:0][hmk_pkg::NUM_VCS-1:0] front_word,
    input logic [NUM_INPUTS-1:0][hmk_pkg::NUM_VCS-1:0][hmk_pkg::INDEX_W-1:0] front_index,
    input logic [NUM_INPUTS-1:0][hmk_pkg::NUM_VCS-1:0] front_abort,
    // Escape rule hold, driven by subswitch buffer state in the large build
    input logic [NUM_INPUTS-1:0][hmk_pkg::NUM_VCS-1:0] escape_hold,
    // Route results
    input logic [NUM_INPUTS-1:0][hmk_pkg::NUM_VCS-1:0] route_valid,
    input logic [NUM_INPUTS-1:0][hmk_pkg::NUM_VCS-1:0][OUTPUT_W-1:0] route_port,
    input logic [NUM_INPUTS-1:0][hmk_pkg::NUM_VCS-1:0][hmk_pkg::NUM_VCS-1:0] route_mask,
    input hmk_pkg::rewrite_t [NUM_INPUTS-1:0][hmk_pkg::NUM_VCS-1:0] route_rewrite,
    // VC allocation of this cycle and ownership
    input logic [REQUESTERS-1:0] va_eligible,
    input logic [REQUESTERS-1:0] va_grant,
    input logic [REQUESTERS-1:0][hmk_pkg::VC_W-1:0] va_grant_vc,
    input logic [REQUESTERS-1:0] va_active,
    // Output credit flags
    input logic [NUM_OUTPUTS-1:0][hmk_pkg::NUM_VCS-1:0] available,
    input logic [NUM_OUTPUTS-1:0] dead,
    // VC allocation of the previous cycle, written into the records now
    output logic [REQUESTERS-1:0] granted,
    output logic [REQUESTERS-1:0] acknowledge,
    // End flits of the previous cycle's grants, whose records clear now
    output logic [REQUESTERS-1:0] ended,
    // Allocation records
    output logic [REQUESTERS-1:0] allocated,
    output logic [REQUESTERS-1:0][OUTPUT_W-1:0] allocated_port,
    output logic [REQUESTERS-1:0][hmk_pkg::VC_W-1:0] allocated_vc,
    // Input grants
    output logic [NUM_INPUTS-1:0] pop,
    output logic [NUM_INPUTS-1:0][hmk_pkg::VC_W-1:0] pop_vc,
    // Output grants
    output logic [NUM_OUTPUTS-1:0] spend,
    output logic [NUM_OUTPUTS-1:0][hmk_pkg::VC_W-1:0] grant_vc,
    output logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] select,
    // Releases of the previous cycle's grants
    output logic [NUM_OUTPUTS-1:0] release_valid,
    output logic [NUM_OUTPUTS-1:0][hmk_pkg::VC_W-1:0] release_vc,
    // Crossbar input words
    output hmk_pkg::xbar_word_t [NUM_INPUTS-1:0] launch_word,
    // A voted copy was repaired in this cycle
    output logic corrected
);

  import hmk_pkg::*;

  typedef struct packed {
    logic                allocated;
    logic [OUTPUT_W-1:0] port;
    logic [VC_W-1:0]     vc;
    rewrite_t            rewrite;
  } record_t;

  // The VC and the port are also held one-hot, so that the output stage
  // selects with them in one gate
  typedef struct packed {
    logic                   valid;
    logic [VC_W-1:0]        vc;
    logic [OUTPUT_W-1:0]    port;
    logic [NUM_VCS-1:0]     vc_hot;
    logic [NUM_OUTPUTS-1:0] port_hot;
  } pick_t;

  // Results of the output stage that change state only in the next cycle
  typedef struct packed {
    logic [NUM_INPUTS-1:0][NUM_VCS-1:0] ended;
    logic [NUM_OUTPUTS-1:0]             release_valid;
    logic [NUM_OUTPUTS-1:0][VC_W-1:0]   release_vc;
  } after_t;

  localparam int unsigned RECORD_W = $bits(record_t);
  localparam int unsigned PICK_W = $bits(pick_t);
  localparam int unsigned GROUPS = (NUM_INPUTS > GROUP_SIZE) ? NUM_INPUTS / GROUP_SIZE : 1;
  localparam int unsigned GROUP_REQUESTERS = REQUESTERS / GROUPS;
  localparam int unsigned GROUP_INPUTS = NUM_INPUTS / GROUPS;

  if (GROUPS * GROUP_REQUESTERS != REQUESTERS) begin : g_group_check
    $error("hmk_swalloc: inputs beyond one group must fill whole groups");
  end
  localparam int unsigned UPPER_W = XBAR_BITS - FLIT_BITS;

  if (XBAR_CHECK_W != FLIT_CHECK_W) begin : g_check_width
    $error("hmk_swalloc: crossbar check bits are formed by linearity and need equal widths");
  end

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------

  record_t [ NUM_INPUTS-1:0][    NUM_VCS-1:0] record_q;
  record_t [ NUM_INPUTS-1:0][    NUM_VCS-1:0] record_next;
  record_t [ NUM_INPUTS-1:0][    NUM_VCS-1:0] grant_q;
  record_t [ NUM_INPUTS-1:0][    NUM_VCS-1:0] grant_next;
  logic    [ NUM_INPUTS-1:0]                  grant_mismatch;
  record_t [ NUM_INPUTS-1:0][    NUM_VCS-1:0] record_now;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] allocated_now;
  after_t                                     after_q;
  after_t                                     after_next;
  logic                                       after_mismatch;
  logic    [NUM_OUTPUTS-1:0]                  release_now;
  pick_t   [ NUM_INPUTS-1:0]                  pick_q;
  pick_t   [ NUM_INPUTS-1:0]                  pick_next;
  logic                                       pick_mismatch;
  logic    [ NUM_INPUTS-1:0]                  record_mismatch;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] route_valid_q;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] arrive;
  logic    [ REQUESTERS-1:0]                  arrive_flat;
  kind_e   [ NUM_INPUTS-1:0][    NUM_VCS-1:0] kind;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] is_start;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] is_end;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] owned;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] held;

  logic    [NUM_OUTPUTS-1:0][    NUM_VCS-1:0] closing;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] in_pick;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] repick_ok;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] stream_q;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] refill;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] credit_hint;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] request_sure;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] request_next;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] request_spec;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] route_closing;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] input_tier;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] input_pick;

  logic    [ NUM_INPUTS-1:0][       VC_W-1:0] picked_vc;
  record_t [ NUM_INPUTS-1:0]                  picked_record;
  logic    [ NUM_INPUTS-1:0]                  picked_control;
  logic    [ NUM_INPUTS-1:0]                  picked_end;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] picked_vc_hot;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] credit_ok;
  logic    [ NUM_INPUTS-1:0]                  dead_port;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] is_error;
  logic    [    NUM_VCS-1:0][NUM_OUTPUTS-1:0] available_by_vc;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] front_ready;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] port_available;
  logic    [ NUM_INPUTS-1:0]                  paid;
  logic    [ NUM_INPUTS-1:0]                  output_request;
  logic    [ NUM_INPUTS-1:0]                  blocked;

  logic    [ NUM_INPUTS-1:0][ NUM_INPUTS-1:0] rival;
  logic    [ NUM_INPUTS-1:0][ NUM_INPUTS-1:0] beats;
  logic    [ NUM_INPUTS-1:0][ NUM_INPUTS-1:0] aged;
  logic    [ NUM_INPUTS-1:0]                  group_grant;
  logic    [ NUM_INPUTS-1:0]                  input_grant;
  logic    [ NUM_INPUTS-1:0][    NUM_VCS-1:0] popped;


  // ---------------------------------------------------------------------------
  // Front decode
  // ---------------------------------------------------------------------------

  // A packet reaches the front of its VC when its route first becomes valid;
  // route latency is equal on every port, so this keeps arrival order.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      route_valid_q <= '0;
    end else begin
      route_valid_q <= route_valid;
    end
  end

  assign arrive      = route_valid & ~route_valid_q;
  assign arrive_flat = arrive;

  // The escape hold stops a VC1 packet from an adaptive input VC while its
  // previous packet still sits downstream in a subswitch buffer. The flat
  // crossbar has no such buffer and ties it low.
  always_comb begin
    for (int p = 0; p < NUM_INPUTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        kind[p][v] = front_word[p][v].flit.kind;
        is_start[p][v] = (kind[p][v] == KIND_HEAD) || (kind[p][v] == KIND_SINGLE);
        is_end[p][v]   = (kind[p][v] == KIND_TAIL) || (kind[p][v] == KIND_SINGLE)
            || (kind[p][v] == KIND_ERROR);
        owned[p][v] = allocated_now[p][v] && va_active[p*NUM_VCS+v];
        is_error[p][v] = kind[p][v] == KIND_ERROR;
        held[p][v] = escape_hold[p][v] && (record_now[p][v].vc == VC_W'(VC_ESCAPE))
            && (v >= VC_ADAPTIVE_A);
      end
    end
  end

  // ===========================================================================
  // Input stage
  // ===========================================================================

  // An output VC is closing while the end flit of its owner sits in a pick
  // register. Its next owner may then pick its head, which can win the
  // output stage in the cycle after the end flit.
  always_comb begin
    closing = '0;
    for (int q = 0; q < NUM_INPUTS; q++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (pick_q[q].valid && (pick_q[q].vc == VC_W'(v)) && front_valid[q][v]
            && is_end[q][v] && owned[q][v]) begin
          closing[record_now[q][v].port][record_now[q][v].vc] = 1'b1;
        end
      end
    end
  end

  // A VC that moved a flit other than its last in the previous cycle may be
  // picked once more while its staging is empty. The input buffer refills
  // staging a cycle after a stream starts from its RAM, and without this pick
  // the output would lose a second cycle. A flit that does not come in time
  // costs only that pick.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_q <= '0;
    end else begin
      stream_q <= popped & ~is_end;
    end
  end

  // The pick of this cycle is used in the next, before this cycle's grant is
  // known. A VC whose front may be granted now is picked again only when
  // that flit does not end its packet, so the next front is the same flit or
  // its successor. The successor may still be on its way into staging, in
  // which case the pick is lost.
  always_comb begin
    for (int p = 0; p < NUM_INPUTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        in_pick[p][v] = pick_q[p].valid && (pick_q[p].vc == VC_W'(v));
        repick_ok[p][v] = !in_pick[p][v] || !owned[p][v] || !is_end[p][v];
        credit_hint[p][v] = available[record_now[p][v].port][record_now[p][v].vc]
            || (dead[record_now[p][v].port] && (kind[p][v] == KIND_ERROR));

        refill[p][v] = stream_q[p][v] && !front_valid[p][v];
        request_sure[p][v] = ((front_valid[p][v] && repick_ok[p][v]) || refill[p][v])
            && !front_abort[p][v] && owned[p][v] && credit_hint[p][v] && !held[p][v];

        request_next[p][v] = front_valid[p][v] && !front_abort[p][v]
            && allocated_now[p][v] && !va_active[p*NUM_VCS+v] && is_start[p][v]
            && closing[record_now[p][v].port][record_now[p][v].vc];

        // A head asking for a VC that is handed over in this cycle can take
        // it now and follow the end flit directly, which matters after a
        // single-flit packet
        route_closing[p][v] =
            ((route_mask[p][v] == NUM_VCS'(1) << VC_CONTROL)
                && closing[route_port[p][v]][VC_CONTROL])
            || ((route_mask[p][v] == NUM_VCS'(1) << VC_ESCAPE)
                && closing[route_port[p][v]][VC_ESCAPE]);

        request_spec[p][v] = front_valid[p][v] && !front_abort[p][v]
            && !allocated_now[p][v] && route_valid[p][v] && is_start[p][v]
            && (va_eligible[p*NUM_VCS+v] || route_closing[p][v]);
      end
    end
  end

  // Tiers, highest first: VC0, then owned or handed-over bulk flits, then
  // speculative bulk heads. A VC picked again with no second flit in staging
  // yields to other bulk flits. Within a tier the oldest packet wins.
  always_comb begin
    logic [NUM_VCS-1:0] any;
    logic [NUM_VCS-1:0] owned_requests;
    logic [NUM_VCS-1:0] lone;
    for (int p = 0; p < NUM_INPUTS; p++) begin
      any            = request_sure[p] | request_next[p] | request_spec[p];
      owned_requests = request_sure[p] | request_next[p];
      lone           = in_pick[p] & ~front_next_valid[p];
      input_tier[p]  = '0;
      if (any[VC_CONTROL]) begin
        input_tier[p][VC_CONTROL] = 1'b1;
      end else if (|(owned_requests & ~lone)) begin
        input_tier[p] = owned_requests & ~lone;
      end else if (|owned_requests) begin
        input_tier[p] = owned_requests;
      end else begin
        input_tier[p] = request_spec[p];
      end
    end
  end

  for (genvar p = 0; p < NUM_INPUTS; p++) begin : g_input
    hmk_age_arb #(
        .N(NUM_VCS)
    ) u_age (
        .clk   (clk),
        .rst_n (rst_n),
        .arrive(arrive[p]),
        .req   (input_tier[p]),
        .gnt   (input_pick[p])
    );
  end

  // The arbiter grant is one-hot, so the pick is an AND-OR of its fields
  always_comb begin
    for (int p = 0; p < NUM_INPUTS; p++) begin
      pick_next[p]        = '0;
      pick_next[p].valid  = |input_pick[p];
      pick_next[p].vc_hot = input_pick[p];
      for (int v = 0; v < NUM_VCS; v++) begin
        logic [OUTPUT_W-1:0] port;
        port = allocated_now[p][v] ? record_now[p][v].port : route_port[p][v];
        pick_next[p].vc |= VC_W'(v) & {VC_W{input_pick[p][v]}};
        pick_next[p].port |= port & {OUTPUT_W{input_pick[p][v]}};
        pick_next[p].port_hot |= (NUM_OUTPUTS'(1) << port) & {NUM_OUTPUTS{input_pick[p][v]}};
      end
    end
  end

  // The pick steers the crossbar, so it is voted like the records
  hmk_tmr_reg #(
      .WIDTH      (NUM_INPUTS * PICK_W),
      .RESET_VALUE('0)
  ) u_pick (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (pick_next),
      .q       (pick_q),
      .mismatch(pick_mismatch)
  );

  // ===========================================================================
  // Output stage
  // ===========================================================================

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int o = 0; o < NUM_OUTPUTS; o++) begin
        available_by_vc[v][o] = available[o][v];
      end
    end
  end

  // The pick, the records and the owners come from registers. The fronts,
  // the route results and the credit flags come late from other units, so
  // each input folds them into one request bit through AND-OR selects
  // steered by the one-hot pick, and the comparisons below read the request
  // bits only in their last gates.
  always_comb begin
    for (int p = 0; p < NUM_INPUTS; p++) begin
      picked_vc[p]      = pick_q[p].vc;
      picked_record[p]  = record_now[p][picked_vc[p]];
      picked_control[p] = pick_q[p].vc_hot[VC_CONTROL];
      picked_vc_hot[p]  = pick_q[p].vc_hot;
      picked_end[p]     = |(pick_q[p].vc_hot & is_end[p]);
      dead_port[p]      = |(pick_q[p].port_hot & dead);

      // The credit flag is looked up for the record and for the grant
      // register, and the record valid bit selects between them last
      for (int v = 0; v < NUM_VCS; v++) begin
        port_available[p][v] = |(pick_q[p].port_hot & available_by_vc[v]);
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        credit_ok[p][v] = (record_q[p][v].allocated ? port_available[p][record_q[p][v].vc]
            : port_available[p][grant_q[p][v].vc]) || (dead_port[p] && is_error[p][v]);
        front_ready[p][v] = pick_q[p].vc_hot[v] && va_active[p*NUM_VCS+v]
            && ((record_q[p][v].allocated && !after_q.ended[p][v])
                || (grant_q[p][v].allocated && route_valid[p][v]))
            && front_valid[p][v] && !front_abort[p][v] && !held[p][v] && credit_ok[p][v];
      end

      // An error end mark sent to a dead output spends no credit, so the
      // truncated packet always releases its VC
      paid[p] = !(dead_port[p] && (|(pick_q[p].vc_hot & is_error[p])));
      output_request[p] = |front_ready[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Arrival order
  // ---------------------------------------------------------------------------

  // One order matrix per group of eight inputs serves every output, because
  // all outputs see the same arrivals. Arrivals become the youngest, and
  // arrivals in one cycle rank from the tie pointer upward, wrapping at the
  // group size. An upset can break the order and leave an output with no
  // oldest request. Such a loop shows among three picks of the group, and
  // the matrix is then rewritten in input order, so the output loses at most
  // that cycle.
  logic [GROUPS-1:0][GROUP_REQUESTERS-1:0][GROUP_REQUESTERS-1:0] older;

  for (genvar g = 0; g < GROUPS; g++) begin : g_order
    localparam int unsigned PAIRS = GROUP_REQUESTERS * (GROUP_REQUESTERS - 1) / 2;
    localparam int unsigned TIE_W = $clog2(GROUP_REQUESTERS);
    localparam logic [TIE_W-1:0] LAST = TIE_W'(GROUP_REQUESTERS - 1);

    logic [           PAIRS-1:0] older_q;
    logic [           PAIRS-1:0] older_next;
    logic [           TIE_W-1:0] tie_q;
    logic [GROUP_REQUESTERS-1:0] group_arrive;
    logic                        repair;

    assign group_arrive = arrive_flat[g*GROUP_REQUESTERS+:GROUP_REQUESTERS];

    always_comb begin
      int unsigned k;
      k = 0;
      older[g] = '1;
      for (int i = 0; i < GROUP_REQUESTERS; i++) begin
        for (int j = i + 1; j < GROUP_REQUESTERS; j++) begin
          older[g][i][j] = older_q[k];
          older[g][j][i] = !older_q[k];
          k++;
        end
      end
    end

    always_comb begin
      repair = 1'b0;
      for (int a = g * GROUP_INPUTS; a < (g + 1) * GROUP_INPUTS; a++) begin
        for (int b = a + 1; b < (g + 1) * GROUP_INPUTS; b++) begin
          for (int c = b + 1; c < (g + 1) * GROUP_INPUTS; c++) begin
            repair |= (aged[a][b] && aged[b][c] && aged[c][a])
                || (aged[b][a] && aged[c][b] && aged[a][c]);
          end
        end
      end
    end

    always_comb begin
      int unsigned k;
      k          = 0;
      older_next = repair ? '1 : older_q;
      for (int i = 0; i < GROUP_REQUESTERS; i++) begin
        for (int j = i + 1; j < GROUP_REQUESTERS; j++) begin
          if (group_arrive[i] && group_arrive[j]) begin
            older_next[k] = !((tie_q > TIE_W'(i)) && (tie_q <= TIE_W'(j)));
          end else if (group_arrive[i]) begin
            older_next[k] = 1'b0;
          end else if (group_arrive[j]) begin
            older_next[k] = 1'b1;
          end
          k++;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        older_q <= '1;
        tie_q   <= '0;
      end else begin
        older_q <= older_next;
        if (|group_arrive) begin
          tie_q <= (tie_q == LAST) ? '0 : tie_q + TIE_W'(1'b1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Comparisons between picks
  // ---------------------------------------------------------------------------

  // Two picks compete when they ask the same output. VC0 wins over bulk at
  // every output, and the age order decides within a class and a group.
  // Every term below except the request bits is known early.
  always_comb begin
    for (int p = 0; p < NUM_INPUTS; p++) begin
      for (int q = 0; q < NUM_INPUTS; q++) begin
        aged[p][q] = 1'b0;
        for (int a = 0; a < NUM_VCS; a++) begin
          for (int b = 0; b < NUM_VCS; b++) begin
            aged[p][q] |= picked_vc_hot[p][a] && picked_vc_hot[q][b]
                && older[p/GROUP_INPUTS][(p%GROUP_INPUTS)*NUM_VCS+a][(q%GROUP_INPUTS)*NUM_VCS+b];
          end
        end
        rival[p][q] = (q != p) && (pick_q[q].port_hot == pick_q[p].port_hot)
            && ((q / GROUP_INPUTS) == (p / GROUP_INPUTS));
        beats[p][q] = picked_control[p] ? (!picked_control[q] || aged[p][q])
            : (!picked_control[q] && aged[p][q]);
      end
    end
  end

  // The oldest request of a group wins. VC0 requests of other groups block
  // bulk requests at the same output.
  always_comb begin
    for (int p = 0; p < NUM_INPUTS; p++) begin
      blocked[p] = 1'b0;
      for (int q = 0; q < NUM_INPUTS; q++) begin
        blocked[p] |= ((q / GROUP_INPUTS) != (p / GROUP_INPUTS))
            && (pick_q[q].port_hot == pick_q[p].port_hot) && picked_control[q]
            && output_request[q];
      end
      group_grant[p] = output_request[p] && (picked_control[p] || !blocked[p]);
      for (int q = 0; q < NUM_INPUTS; q++) begin
        if (rival[p][q]) begin
          group_grant[p] &= beats[p][q] || !output_request[q];
        end
      end
    end
  end

  // With more than one group the group winners of an output take turns
  if (GROUPS == 1) begin : g_single
    assign input_grant = group_grant;
  end else begin : g_turns
    logic [NUM_OUTPUTS-1:0][GROUPS-1:0] group_request;
    logic [NUM_OUTPUTS-1:0][GROUPS-1:0] group_turn;

    always_comb begin
      group_request = '0;
      for (int p = 0; p < NUM_INPUTS; p++) begin
        for (int o = 0; o < NUM_OUTPUTS; o++) begin
          group_request[o][p/GROUP_INPUTS] |= group_grant[p] && pick_q[p].port_hot[o];
        end
      end
      for (int p = 0; p < NUM_INPUTS; p++) begin
        input_grant[p] = 1'b0;
        for (int o = 0; o < NUM_OUTPUTS; o++) begin
          input_grant[p] |= group_grant[p] && pick_q[p].port_hot[o]
              && group_turn[o][p/GROUP_INPUTS];
        end
      end
    end

    for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_output
      hmk_rr_arb #(
          .N(GROUPS)
      ) u_turn (
          .clk    (clk),
          .rst_n  (rst_n),
          .req    (group_request[o]),
          .advance(1'b1),
          .gnt    (group_turn[o])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Grants
  // ---------------------------------------------------------------------------

  // Each pick asks one output, so the pop is the grant of the input itself
  always_comb begin
    for (int p = 0; p < NUM_INPUTS; p++) begin
      pop[p]    = input_grant[p];
      pop_vc[p] = picked_vc[p];
    end
  end

  always_comb begin
    for (int o = 0; o < NUM_OUTPUTS; o++) begin
      spend[o]       = 1'b0;
      release_now[o] = 1'b0;
      grant_vc[o]    = '0;
      for (int p = 0; p < NUM_INPUTS; p++) begin
        select[o][p] = input_grant[p] && pick_q[p].port_hot[o];
        grant_vc[o] |= picked_record[p].vc & {VC_W{select[o][p]}};
        spend[o] |= select[o][p] && paid[p];
        release_now[o] |= select[o][p] && picked_end[p];
      end
    end
  end

  // The end of a packet releases its output VC and frees its record in the
  // next cycle, so no state that the allocators read hangs on this stage.
  // The records and the owners are read through the registered ends until
  // then.
  always_comb begin
    after_next.ended         = popped & is_end;
    after_next.release_valid = release_now;
    after_next.release_vc    = grant_vc;
  end

  hmk_tmr_reg #(
      .WIDTH      ($bits(after_t)),
      .RESET_VALUE('0)
  ) u_after (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (after_next),
      .q       (after_q),
      .mismatch(after_mismatch)
  );

  assign release_valid = after_q.release_valid;
  assign release_vc    = after_q.release_vc;

  // ---------------------------------------------------------------------------
  // Crossbar input words
  // ---------------------------------------------------------------------------

  // The check bits follow from the staging code by linearity: the flit keeps
  // its own columns, and only the fields above it are encoded here.
  for (genvar p = 0; p < NUM_INPUTS; p++) begin : g_launch
    xbar_flit_t                    fields;
    logic       [     UPPER_W-1:0] upper;
    logic       [XBAR_CHECK_W-1:0] upper_check;

    always_comb begin
      fields.rewrite = is_start[p][picked_vc[p]] ? picked_record[p].rewrite : '0;
      fields.vc      = picked_record[p].vc;
      fields.port    = PORT_W'(pick_q[p].port);
      fields.index   = front_index[p][picked_vc[p]];
      fields.flit    = front_word[p][picked_vc[p]].flit;
      upper          = fields[XBAR_BITS-1:FLIT_BITS];
    end

    hmk_secded_enc #(
        .DATA_W (XBAR_BITS),
        .CHECK_W(XBAR_CHECK_W)
    ) u_enc (
        .data ({upper, {FLIT_BITS{1'b0}}}),
        .check(upper_check)
    );

    assign launch_word[p].flit  = fields;
    assign launch_word[p].check = upper_check ^ front_word[p][picked_vc[p]].check;
  end

  // ===========================================================================
  // Allocation records
  // ===========================================================================

  // The grant register holds the VC allocation of the previous cycle with
  // the port and rewrite of the request that was granted. The route unit
  // re-selects waiting heads, and a port taken from a later cycle would let
  // an abort free a VC of another output. Until the record is written, the
  // stages read the grant in its place.
  //
  // The route unit drops or withdraws a head in the grant cycle without
  // seeing the grant, so a grant is acknowledged only while the route is
  // still offered. Otherwise the record stays free for the next head.
  always_comb begin
    for (int p = 0; p < NUM_INPUTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        grant_next[p][v].allocated = va_grant[p*NUM_VCS+v];
        grant_next[p][v].port = route_port[p][v];
        grant_next[p][v].vc = va_grant_vc[p*NUM_VCS+v];
        grant_next[p][v].rewrite = route_rewrite[p][v];

        acknowledge[p*NUM_VCS+v] = grant_q[p][v].allocated && route_valid[p][v]
            && !front_abort[p][v];
        allocated_now[p][v] = (record_q[p][v].allocated && !after_q.ended[p][v])
            || acknowledge[p*NUM_VCS+v];
        record_now[p][v] = record_q[p][v].allocated ? record_q[p][v] : grant_q[p][v];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_INPUTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        popped[p][v]      = pop[p] && (picked_vc[p] == VC_W'(v));
        record_next[p][v] = record_q[p][v];
        if (!record_q[p][v].allocated) begin
          record_next[p][v]           = grant_q[p][v];
          record_next[p][v].allocated = acknowledge[p*NUM_VCS+v];
        end
        if (after_q.ended[p][v] || front_abort[p][v]) begin
          record_next[p][v].allocated = 1'b0;
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_INPUTS; p++) begin : g_grant
    hmk_tmr_reg #(
        .WIDTH      (NUM_VCS * RECORD_W),
        .RESET_VALUE('0)
    ) u_grant (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (1'b1),
        .d       (grant_next[p]),
        .q       (grant_q[p]),
        .mismatch(grant_mismatch[p])
    );
  end

  for (genvar p = 0; p < NUM_INPUTS; p++) begin : g_record
    hmk_tmr_reg #(
        .WIDTH      (NUM_VCS * RECORD_W),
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

  assign corrected = pick_mismatch || (|record_mismatch) || (|grant_mismatch) || after_mismatch;

  always_comb begin
    for (int p = 0; p < NUM_INPUTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        allocated[p*NUM_VCS+v]      = record_q[p][v].allocated;
        granted[p*NUM_VCS+v]        = grant_q[p][v].allocated;
        ended[p*NUM_VCS+v]          = after_q.ended[p][v];
        allocated_port[p*NUM_VCS+v] = record_q[p][v].port;
        allocated_vc[p*NUM_VCS+v]   = record_q[p][v].vc;
      end
    end
  end

endmodule
