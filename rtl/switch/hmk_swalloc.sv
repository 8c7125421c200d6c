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
    input hmk_pkg::flit_word_t [NUM_INPUTS-1:0][hmk_pkg::NUM_VCS-1:0] front_word,
    input logic [NUM_INPUTS-1:0][hmk_pkg::NUM_VCS-1:0][hmk_pkg::INDEX_W-1:0] front_index,
    input logic [NUM_INPUTS-1:0][hmk_pkg::NUM_VCS-1:0] front_abort,
    // Escape rule hold, driven by subswitch buffer state in the large build
    input logic [NUM_INPUTS-1:0][hmk_pkg::NUM_VCS-1:0] escape_hold,
    // Route results
    input logic [NUM_INPUTS-1:0][hmk_pkg::NUM_VCS-1:0] route_valid,
    input logic [NUM_INPUTS-1:0][hmk_pkg::NUM_VCS-1:0][OUTPUT_W-1:0] route_port,
    input hmk_pkg::rewrite_t [NUM_INPUTS-1:0][hmk_pkg::NUM_VCS-1:0] route_rewrite,
    // VC allocation of this cycle
    input logic [REQUESTERS-1:0] va_eligible,
    input logic [REQUESTERS-1:0] va_grant,
    input logic [REQUESTERS-1:0][hmk_pkg::VC_W-1:0] va_grant_vc,
    // Output credit state
    input logic [NUM_OUTPUTS-1:0][hmk_pkg::NUM_VCS-1:0] available,
    input logic [NUM_OUTPUTS-1:0] dead,
    // Allocation records
    output logic [REQUESTERS-1:0] allocated,
    output logic [REQUESTERS-1:0][OUTPUT_W-1:0] allocated_port,
    output logic [REQUESTERS-1:0][hmk_pkg::VC_W-1:0] allocated_vc,
    // Input grants
    output logic [NUM_INPUTS-1:0] pop,
    output logic [NUM_INPUTS-1:0][hmk_pkg::VC_W-1:0] pop_vc,
    // Output grants
    output logic [NUM_OUTPUTS-1:0] spend,
    output logic [NUM_OUTPUTS-1:0] release_valid,
    output logic [NUM_OUTPUTS-1:0][hmk_pkg::VC_W-1:0] grant_vc,
    output logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] select,
    // Crossbar input words
    output hmk_pkg::xbar_word_t [NUM_INPUTS-1:0] launch_word
);

  import hmk_pkg::*;

  // Vote mismatches are repaired in place and not counted by this unit
  /* verilator lint_off PINCONNECTEMPTY */

  typedef struct packed {
    logic                allocated;
    logic [OUTPUT_W-1:0] port;
    logic [VC_W-1:0]     vc;
    rewrite_t            rewrite;
  } record_t;

  localparam int unsigned RECORD_W = $bits(record_t);
  localparam int unsigned GROUPS = (NUM_INPUTS > GROUP_SIZE) ? NUM_INPUTS / GROUP_SIZE : 1;
  localparam int unsigned GROUP_REQUESTERS = REQUESTERS / GROUPS;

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

  record_t [ NUM_INPUTS-1:0][   NUM_VCS-1:0]               record_q;
  record_t [ NUM_INPUTS-1:0][   NUM_VCS-1:0]               record_next;
  logic    [ NUM_INPUTS-1:0][   NUM_VCS-1:0]               route_valid_q;
  logic    [ NUM_INPUTS-1:0][   NUM_VCS-1:0]               arrive;
  logic    [ REQUESTERS-1:0]                               arrive_flat;
  kind_e   [ NUM_INPUTS-1:0][   NUM_VCS-1:0]               kind;
  logic    [ NUM_INPUTS-1:0][   NUM_VCS-1:0]               is_start;
  logic    [ NUM_INPUTS-1:0][   NUM_VCS-1:0]               is_end;
  logic    [ NUM_INPUTS-1:0][   NUM_VCS-1:0]               credit_ok;
  logic    [ NUM_INPUTS-1:0][   NUM_VCS-1:0]               request_sure;
  logic    [ NUM_INPUTS-1:0][   NUM_VCS-1:0]               request_spec;
  logic    [ NUM_INPUTS-1:0][   NUM_VCS-1:0][OUTPUT_W-1:0] target;

  logic    [ NUM_INPUTS-1:0][   NUM_VCS-1:0]               input_tier;
  logic    [ NUM_INPUTS-1:0][   NUM_VCS-1:0]               input_pick;
  logic    [ NUM_INPUTS-1:0]                               input_valid;
  logic    [ NUM_INPUTS-1:0][      VC_W-1:0]               input_vc;
  logic    [ NUM_INPUTS-1:0][  OUTPUT_W-1:0]               input_port;
  logic    [ NUM_INPUTS-1:0]                               input_spec;
  logic    [ NUM_INPUTS-1:0]                               input_control;

  logic    [NUM_OUTPUTS-1:0][REQUESTERS-1:0]               output_tier;
  logic    [NUM_OUTPUTS-1:0][REQUESTERS-1:0]               output_pick;
  logic    [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0]               output_input;
  logic    [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0]               final_grant;

  logic    [ NUM_INPUTS-1:0][      VC_W-1:0]               launch_vc;
  logic    [ NUM_INPUTS-1:0][   NUM_VCS-1:0]               popped;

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

  always_comb begin
    for (int p = 0; p < NUM_INPUTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        kind[p][v] = front_word[p][v].flit.kind;
        is_start[p][v] = (kind[p][v] == KIND_HEAD) || (kind[p][v] == KIND_SINGLE);
        is_end[p][v]   = (kind[p][v] == KIND_TAIL) || (kind[p][v] == KIND_SINGLE)
            || (kind[p][v] == KIND_ERROR);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  // An error end mark to a dead output needs no credit, so the truncated
  // packet always releases its VC. The escape hold stops a VC1 packet from
  // an adaptive input VC while its previous packet still sits downstream in
  // a subswitch buffer. The flat crossbar has no such buffer and ties it low.
  always_comb begin
    for (int p = 0; p < NUM_INPUTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        credit_ok[p][v] = available[record_q[p][v].port][record_q[p][v].vc]
            || (dead[record_q[p][v].port] && (kind[p][v] == KIND_ERROR));

        request_sure[p][v] = front_valid[p][v] && record_q[p][v].allocated && !front_abort[p][v]
            && credit_ok[p][v]
            && !(escape_hold[p][v] && (record_q[p][v].vc == VC_W'(VC_ESCAPE)) && (v >= VC_ADAPTIVE_A));

        request_spec[p][v] = front_valid[p][v] && !record_q[p][v].allocated && route_valid[p][v]
            && !front_abort[p][v] && is_start[p][v] && va_eligible[p*NUM_VCS+v];

        target[p][v] = record_q[p][v].allocated ? record_q[p][v].port : route_port[p][v];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------

  // Tiers, highest first: VC0, then allocated bulk flits, then speculative
  // bulk heads. Within the bulk tiers the oldest packet wins.
  always_comb begin
    for (int p = 0; p < NUM_INPUTS; p++) begin
      input_tier[p] = '0;
      if (request_sure[p][VC_CONTROL] || request_spec[p][VC_CONTROL]) begin
        input_tier[p][VC_CONTROL] = 1'b1;
      end else if (|request_sure[p]) begin
        input_tier[p] = request_sure[p];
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

  always_comb begin
    for (int p = 0; p < NUM_INPUTS; p++) begin
      input_valid[p]   = |input_pick[p];
      input_vc[p]      = '0;
      input_port[p]    = '0;
      input_spec[p]    = 1'b0;
      input_control[p] = input_pick[p][VC_CONTROL];
      for (int v = 0; v < NUM_VCS; v++) begin
        if (input_pick[p][v]) begin
          input_vc[p]   = VC_W'(v);
          input_port[p] = target[p][v];
          input_spec[p] = !record_q[p][v].allocated;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------

  // Every output stage sees the same arrivals, so the order matrices agree.
  // The request vector is one-hot per input at the VC the input stage chose.
  always_comb begin
    logic [3:0][REQUESTERS-1:0] tier;
    for (int o = 0; o < NUM_OUTPUTS; o++) begin
      tier = '0;
      for (int p = 0; p < NUM_INPUTS; p++) begin
        if (input_valid[p] && (input_port[p] == OUTPUT_W'(o))) begin
          tier[{!input_control[p], input_spec[p]}][p*NUM_VCS+int'(input_vc[p])] = 1'b1;
        end
      end
      if (|tier[0]) begin
        output_tier[o] = tier[0];
      end else if (|tier[1]) begin
        output_tier[o] = tier[1];
      end else if (|tier[2]) begin
        output_tier[o] = tier[2];
      end else begin
        output_tier[o] = tier[3];
      end
    end
  end

  // Age is ordered within each group of eight inputs. With more than one
  // group the group winners take turns, which keeps every matrix small.
  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_output
    logic [GROUPS-1:0][GROUP_REQUESTERS-1:0] group_pick;
    logic [GROUPS-1:0]                       group_request;
    logic [GROUPS-1:0]                       group_turn;

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      hmk_age_arb #(
          .N(GROUP_REQUESTERS)
      ) u_age (
          .clk   (clk),
          .rst_n (rst_n),
          .arrive(arrive_flat[g*GROUP_REQUESTERS+:GROUP_REQUESTERS]),
          .req   (output_tier[o][g*GROUP_REQUESTERS+:GROUP_REQUESTERS]),
          .gnt   (group_pick[g])
      );
      assign group_request[g] = |group_pick[g];
    end

    if (GROUPS == 1) begin : g_single
      assign group_turn = group_request;
    end else begin : g_turns
      hmk_rr_arb #(
          .N(GROUPS)
      ) u_turn (
          .clk    (clk),
          .rst_n  (rst_n),
          .req    (group_request),
          .advance(1'b1),
          .gnt    (group_turn)
      );
    end

    always_comb begin
      for (int g = 0; g < GROUPS; g++) begin
        output_pick[o][g*GROUP_REQUESTERS+:GROUP_REQUESTERS] =
            group_pick[g] & {GROUP_REQUESTERS{group_turn[g]}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Speculation
  // ---------------------------------------------------------------------------

  // A speculative winner keeps its grant only if VA gave it a VC this cycle.
  always_comb begin
    for (int o = 0; o < NUM_OUTPUTS; o++) begin
      for (int p = 0; p < NUM_INPUTS; p++) begin
        output_input[o][p] = |output_pick[o][p*NUM_VCS+:NUM_VCS];
        final_grant[o][p]  = output_input[o][p]
            && (!input_spec[p] || va_grant[p*NUM_VCS+int'(input_vc[p])]);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_INPUTS; p++) begin
      pop[p] = 1'b0;
      pop_vc[p] = input_vc[p];
      launch_vc[p] = input_spec[p] ? va_grant_vc[p*NUM_VCS+int'(input_vc[p])]
                                   : record_q[p][input_vc[p]].vc;
      for (int o = 0; o < NUM_OUTPUTS; o++) begin
        pop[p] |= final_grant[o][p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output grants
  // ---------------------------------------------------------------------------

  // An error end mark sent to a dead output spends nothing, and the output
  // queue refunds no credit when it discards one.
  always_comb begin
    for (int o = 0; o < NUM_OUTPUTS; o++) begin
      spend[o]         = 1'b0;
      release_valid[o] = 1'b0;
      grant_vc[o]      = '0;
      select[o]        = final_grant[o];
      for (int p = 0; p < NUM_INPUTS; p++) begin
        if (final_grant[o][p]) begin
          grant_vc[o]      = launch_vc[p];
          spend[o]         = !(dead[o] && (kind[p][input_vc[p]] == KIND_ERROR));
          release_valid[o] = is_end[p][input_vc[p]];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Crossbar input words
  // ---------------------------------------------------------------------------

  // The check bits follow from the staging code by linearity: the flit keeps
  // its own columns, and only the fields above it are encoded here.
  for (genvar p = 0; p < NUM_INPUTS; p++) begin : g_launch
    xbar_flit_t                    fields;
    logic       [     UPPER_W-1:0] upper;
    logic       [XBAR_CHECK_W-1:0] upper_check;
    rewrite_t                      rewrite;

    always_comb begin
      rewrite = '0;
      if (is_start[p][input_vc[p]]) begin
        rewrite = record_q[p][input_vc[p]].allocated ? record_q[p][input_vc[p]].rewrite
                                                     : route_rewrite[p][input_vc[p]];
      end
      fields.rewrite = rewrite;
      fields.vc      = launch_vc[p];
      fields.port    = PORT_W'(input_port[p]);
      fields.index   = front_index[p][input_vc[p]];
      fields.flit    = front_word[p][input_vc[p]].flit;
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
    assign launch_word[p].check = upper_check ^ front_word[p][input_vc[p]].check;
  end

  // ---------------------------------------------------------------------------
  // Allocation records
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int p = 0; p < NUM_INPUTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        popped[p][v]      = pop[p] && (pop_vc[p] == VC_W'(v));
        record_next[p][v] = record_q[p][v];
        if (va_grant[p*NUM_VCS+v]) begin
          record_next[p][v].allocated = 1'b1;
          record_next[p][v].port      = route_port[p][v];
          record_next[p][v].vc        = va_grant_vc[p*NUM_VCS+v];
          record_next[p][v].rewrite   = route_rewrite[p][v];
        end
        if ((popped[p][v] && is_end[p][v]) || front_abort[p][v]) begin
          record_next[p][v].allocated = 1'b0;
        end
      end
    end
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
        .mismatch()
    );
  end

  always_comb begin
    for (int p = 0; p < NUM_INPUTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        allocated[p*NUM_VCS+v]      = record_q[p][v].allocated;
        allocated_port[p*NUM_VCS+v] = record_q[p][v].port;
        allocated_vc[p*NUM_VCS+v]   = record_q[p][v].vc;
      end
    end
  end

endmodule
