// =============================================================================
// hmk_vcalloc.sv
// Output VC allocator of one output port
// =============================================================================

module hmk_vcalloc #(
    parameter  int unsigned PORT        = 0,
    parameter  int unsigned NUM_INPUTS  = hmk_pkg::NUM_PORTS,
    parameter  bit          NEXT_OWNER  = 1'b1,
    parameter  bit          ABORT_BY_VC = 1'b0,
    parameter  bit          STAGED      = 1'b0,
    localparam int unsigned REQUESTERS  = NUM_INPUTS * hmk_pkg::NUM_VCS,
    localparam int unsigned REQUESTER_W = $clog2(REQUESTERS)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic [      REQUESTERS-1:0]                       request,
    input  logic [      REQUESTERS-1:0][hmk_pkg::NUM_VCS-1:0] vc_mask,
    input  logic [      REQUESTERS-1:0]                       abort,
    input  logic [      REQUESTERS-1:0][   hmk_pkg::VC_W-1:0] abort_vc,
    input  logic [hmk_pkg::NUM_VCS-1:0]                       available,
    input  logic                                              live,
    input  logic                                              release_valid,
    input  logic [   hmk_pkg::VC_W-1:0]                       release_vc,
    output logic [      REQUESTERS-1:0]                       eligible,
    output logic [      REQUESTERS-1:0]                       grant,
    output logic [      REQUESTERS-1:0][   hmk_pkg::VC_W-1:0] grant_vc,
    output logic [hmk_pkg::NUM_VCS-1:0]                       busy,
    output logic [hmk_pkg::NUM_VCS-1:0][     REQUESTER_W-1:0] owner,
    output logic [hmk_pkg::NUM_VCS-1:0]                       next_valid,
    output logic [hmk_pkg::NUM_VCS-1:0][     REQUESTER_W-1:0] next_owner,
    output logic [      REQUESTERS-1:0]                       active,
    output logic                                              corrected
);

  import hmk_pkg::*;

  localparam int unsigned GROUP_REQUESTERS = (REQUESTERS > GROUP_SIZE * NUM_VCS)
      ? GROUP_SIZE * NUM_VCS : REQUESTERS;
  localparam int unsigned GROUPS = REQUESTERS / GROUP_REQUESTERS;

  typedef struct packed {
    logic [NUM_VCS-1:0]                  busy;
    logic [NUM_VCS-1:0][REQUESTER_W-1:0] owner;
    logic [NUM_VCS-1:0]                  next_valid;
    logic [NUM_VCS-1:0][REQUESTER_W-1:0] next_owner;
  } state_t;

  localparam int unsigned STATE_W = $bits(state_t);

  typedef struct packed {
    logic [NUM_VCS-1:0] free;
    logic [NUM_VCS-1:0] open;
    logic               live;
  } grantable_t;

  // Grant of the previous cycle per output VC, applied in this cycle
  typedef struct packed {
    logic                   valid;
    logic                   free;
    logic [REQUESTER_W-1:0] requester;
  } pending_t;

  if (PORT >= hmk_pkg::NUM_PORTS) begin : g_port_check
    $error("hmk_vcalloc: PORT out of range");
  end

  if (GROUPS * GROUP_REQUESTERS != REQUESTERS) begin : g_group_check
    $error("hmk_vcalloc: inputs beyond one group must fill whole groups");
  end

  // Lowest set bit, found with a prefix OR of logarithmic depth
  function automatic logic [GROUP_REQUESTERS-1:0] first_in_group(
      input logic [GROUP_REQUESTERS-1:0] bits);
    logic [GROUP_REQUESTERS-1:0] below;
    below = bits << 1;
    for (int shift = 1; shift < GROUP_REQUESTERS; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return bits & ~below;
  endfunction

  function automatic logic [GROUP_REQUESTERS-1:0] above_in_group(
      input logic [GROUP_REQUESTERS-1:0] bits);
    logic [GROUP_REQUESTERS-1:0] above;
    above = bits << 1;
    for (int shift = 1; shift < GROUP_REQUESTERS; shift = shift * 2) begin
      above = above | (above << shift);
    end
    return above;
  endfunction

  // Groups are few, so a plain chain is short enough
  function automatic logic [GROUPS-1:0] above_group(input logic [GROUPS-1:0] bits);
    logic [GROUPS-1:0] above;
    above = '0;
    for (int i = 1; i < GROUPS; i++) begin
      above[i] = above[i-1] | bits[i-1];
    end
    return above;
  endfunction

  function automatic logic [GROUPS-1:0] first_group(input logic [GROUPS-1:0] bits);
    return bits & ~above_group(bits);
  endfunction

  state_t                                       state_q;
  state_t                                       state_next;
  logic                                         state_mismatch;
  // The live copy and the pending grants are read by the staged allocator only
  /* verilator lint_off UNUSEDSIGNAL */
  grantable_t                                   grantable_q;
  pending_t   [   NUM_VCS-1:0]                  pending_next;
  /* verilator lint_on UNUSEDSIGNAL */
  grantable_t                                   grantable_next;
  logic                                         grantable_mismatch;
  logic       [   NUM_VCS-1:0]                  free;
  logic       [   NUM_VCS-1:0]                  queue_open;
  logic       [REQUESTERS-1:0]                  single;
  logic       [   NUM_VCS-1:0][ REQUESTERS-1:0] candidate;
  logic       [   NUM_VCS-1:0][ REQUESTERS-1:0] pick;
  logic       [   NUM_VCS-1:0][ REQUESTERS-1:0] taken;
  logic       [REQUESTERS-1:0]                  picked_lower;
  logic       [   NUM_VCS-1:0]                  released;
  logic       [   NUM_VCS-1:0]                  next_aborted;
  logic       [   NUM_VCS-1:0][ REQUESTERS-1:0] owner_hot;
  logic       [   NUM_VCS-1:0][ REQUESTERS-1:0] abort_here;
  logic       [   NUM_VCS-1:0]                  release_now;
  pending_t   [   NUM_VCS-1:0]                  pending_q;
  logic                                         pending_mismatch;
  logic       [   NUM_VCS-1:0][ REQUESTERS-1:0] apply;
  logic       [   NUM_VCS-1:0][REQUESTER_W-1:0] applied;
  logic       [   NUM_VCS-1:0][REQUESTER_W-1:0] taken_index;

  // ---------------------------------------------------------------------------
  // Candidates per output VC
  // ---------------------------------------------------------------------------

  // A free VC is handed out only with a credit, so its first flit can leave
  // at once. A head whose class names one VC may also take the next-owner
  // slot of that VC while it is busy. Nothing is granted in reset, because
  // the units around may still show stale fronts.
  always_comb begin
    for (int o = 0; o < NUM_VCS; o++) begin
      release_now[o] = release_valid && (release_vc == VC_W'(o));
    end
  end

  // In the staged allocator the release and the grant of the previous cycle
  // are applied in this cycle, after the masks were registered. Each VC is
  // offered as the update of this cycle leaves it: a grant into a free VC,
  // or into the slot of a VC released now, leaves an empty slot, and a
  // release with no next owner leaves the VC free.
  // Read by the checker in every allocator
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_VCS-1:0] pending_valid;
  logic [NUM_VCS-1:0] pending_free;
  logic [NUM_VCS-1:0][REQUESTER_W-1:0] pending_requester;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int o = 0; o < NUM_VCS; o++) begin
      pending_valid[o]     = pending_q[o].valid;
      pending_free[o]      = pending_q[o].free;
      pending_requester[o] = pending_q[o].requester;
    end
  end

  if (STAGED) begin : g_staged_masks
    always_comb begin
      for (int o = 0; o < NUM_VCS; o++) begin
        free[o] = (grantable_q.free[o]
            || (release_now[o] && !state_q.next_valid[o] && grantable_q.live))
            && !pending_valid[o] && available[o] && rst_n;
        queue_open[o] = (pending_valid[o] ? (pending_free[o] || release_now[o])
            : ((grantable_q.open[o] && !release_now[o]) || (release_now[o] && state_q.next_valid[o])))
            && grantable_q.live && NEXT_OWNER && rst_n;
      end
    end
  end else begin : g_masks
    assign free       = grantable_q.free & available & {NUM_VCS{rst_n}};
    assign queue_open = grantable_q.open & {NUM_VCS{rst_n}};
  end

  // A requester never follows itself. In the large build an input VC can
  // still own a VC with the tail of one packet while its next head asks.
  always_comb begin
    for (int o = 0; o < NUM_VCS; o++) begin
      owner_hot[o] = REQUESTERS'(1) << state_q.owner[o];
    end
  end

  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      single[r] = (vc_mask[r] == NUM_VCS'(1) << VC_CONTROL)
          || (vc_mask[r] == NUM_VCS'(1) << VC_ESCAPE);
      eligible[r] = 1'b0;
      for (int o = 0; o < NUM_VCS; o++) begin
        candidate[o][r] = request[r] && !abort[r] && vc_mask[r][o]
            && (free[o] || (queue_open[o] && single[r] && !owner_hot[o][r]));
        eligible[r] |= request[r] && !abort[r] && vc_mask[r][o] && free[o];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Round robin per output VC
  // ---------------------------------------------------------------------------

  // Each group of eight inputs has its own round robin, and a second one
  // picks among the group winners in the same cycle. Both find the first
  // requester at or above a registered mask, else the first of all.
  for (genvar o = 0; o < NUM_VCS; o++) begin : g_vc
    logic [GROUPS-1:0][GROUP_REQUESTERS-1:0] group_mask_q;
    logic [GROUPS-1:0][GROUP_REQUESTERS-1:0] group_pick;
    // Read only when there is more than one group
    /* verilator lint_off UNUSEDSIGNAL */
    logic [GROUPS-1:0]                       group_request;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [GROUPS-1:0]                       turn;

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic [GROUP_REQUESTERS-1:0] slice;
      logic [GROUP_REQUESTERS-1:0] upper_pick;
      logic [GROUP_REQUESTERS-1:0] lower_pick;

      assign slice            = candidate[o][g*GROUP_REQUESTERS+:GROUP_REQUESTERS];
      assign upper_pick       = first_in_group(slice & group_mask_q[g]);
      assign lower_pick       = first_in_group(slice);
      assign group_pick[g]    = (|(slice & group_mask_q[g])) ? upper_pick : lower_pick;
      assign group_request[g] = |slice;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          group_mask_q[g] <= '1;
        end else if (|taken[o][g*GROUP_REQUESTERS+:GROUP_REQUESTERS]) begin
          group_mask_q[g] <= above_in_group(group_pick[g]);
        end
      end
    end

    if (GROUPS == 1) begin : g_single
      assign turn = 1'b1;
    end else begin : g_turns
      logic [GROUPS-1:0] turn_mask_q;
      logic [GROUPS-1:0] upper_turn;
      logic [GROUPS-1:0] lower_turn;

      assign upper_turn = first_group(group_request & turn_mask_q);
      assign lower_turn = first_group(group_request);
      assign turn       = (|(group_request & turn_mask_q)) ? upper_turn : lower_turn;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          turn_mask_q <= '1;
        end else if (|taken[o]) begin
          turn_mask_q <= above_group(turn);
        end
      end
    end

    always_comb begin
      for (int g = 0; g < GROUPS; g++) begin
        pick[o][g*GROUP_REQUESTERS+:GROUP_REQUESTERS] = group_pick[g] & {GROUP_REQUESTERS{turn[g]}};
      end
    end
  end

  // Only VC0-class heads ask for output VC0, so class priority needs no logic
  // here. A requester that wins two VCs keeps the lower one, and the other
  // stays free for the next cycle.
  always_comb begin
    picked_lower = '0;
    for (int o = 0; o < NUM_VCS; o++) begin
      taken[o]     = pick[o] & ~picked_lower;
      picked_lower = picked_lower | pick[o];
    end
  end

  // Picks are one-hot, so the index is an OR of the requester numbers
  always_comb begin
    for (int o = 0; o < NUM_VCS; o++) begin
      taken_index[o] = '0;
      for (int r = 0; r < REQUESTERS; r++) begin
        taken_index[o] |= REQUESTER_W'(r) & {REQUESTER_W{taken[o][r]}};
      end
    end
  end

  // The lowest VC a requester wins is the one it takes, so the grant and its
  // VC follow from the picks without waiting for the resolution above
  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      grant[r]    = 1'b0;
      grant_vc[r] = '0;
      for (int o = NUM_VCS - 1; o >= 0; o--) begin
        if (pick[o][r]) begin
          grant[r]    = 1'b1;
          grant_vc[r] = VC_W'(o);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ownership
  // ---------------------------------------------------------------------------

  // A tail, single or error end mark that wins the output stage releases its
  // VC at once, and the next owner takes it over. An abort releases a VC
  // whose head never left, or empties the next-owner slot, and it wins over
  // a release in the same cycle. Where an input VC can hold two VCs of the
  // port, one per packet, the abort names the VC of its own packet.
  always_comb begin
    for (int o = 0; o < NUM_VCS; o++) begin
      for (int r = 0; r < REQUESTERS; r++) begin
        abort_here[o][r] = abort[r] && (!ABORT_BY_VC || (abort_vc[r] == VC_W'(o)));
      end
      released[o] = release_now[o] || (state_q.busy[o] && abort_here[o][state_q.owner[o]]);
      next_aborted[o] = state_q.next_valid[o] && abort_here[o][state_q.next_owner[o]];
    end
  end

  always_comb begin
    state_next = state_q;
    for (int o = 0; o < NUM_VCS; o++) begin
      if (released[o]) begin
        state_next.busy[o]       = state_q.next_valid[o] && !next_aborted[o];
        state_next.owner[o]      = state_q.next_owner[o];
        state_next.next_valid[o] = 1'b0;
      end else if (next_aborted[o]) begin
        state_next.next_valid[o] = 1'b0;
      end

      // A grant into the slot of a VC released in the same cycle owns it
      if (|apply[o]) begin
        if (state_next.busy[o]) begin
          state_next.next_valid[o] = 1'b1;
          state_next.next_owner[o] = applied[o];
        end else begin
          state_next.busy[o]  = 1'b1;
          state_next.owner[o] = applied[o];
        end
      end
    end
  end

  // The staged allocator registers its grant and writes the owner state
  // from it in the next cycle. A requester that aborts in that cycle loses
  // the grant.
  if (STAGED) begin : g_pending
    always_comb begin
      for (int o = 0; o < NUM_VCS; o++) begin
        pending_next[o].valid     = |taken[o];
        pending_next[o].free      = free[o];
        pending_next[o].requester = taken_index[o];
        applied[o]                = pending_q[o].requester;
        for (int r = 0; r < REQUESTERS; r++) begin
          apply[o][r] = pending_q[o].valid && (pending_q[o].requester == REQUESTER_W'(r))
              && !abort_here[o][r];
        end
      end
    end

    hmk_tmr_reg #(
        .WIDTH      ($bits(pending_q)),
        .RESET_VALUE('0)
    ) u_pending (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (1'b1),
        .d       (pending_next),
        .q       (pending_q),
        .mismatch(pending_mismatch)
    );
  end else begin : g_direct
    assign apply            = taken;
    assign applied          = taken_index;
    assign pending_next     = '0;
    assign pending_q        = '0;
    assign pending_mismatch = 1'b0;
  end

  hmk_tmr_reg #(
      .WIDTH      (STATE_W),
      .RESET_VALUE('0)
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (state_next),
      .q       (state_q),
      .mismatch(state_mismatch)
  );

  // The masks of free and open VCs are registered with the state they follow,
  // which keeps the vote and the live port off the grant path. A dead port
  // therefore stops taking heads one cycle after its live bit falls.
  always_comb begin
    for (int o = 0; o < NUM_VCS; o++) begin
      grantable_next.free[o] = !state_next.busy[o] && live;
      grantable_next.open[o] = state_next.busy[o] && !state_next.next_valid[o] && live
          && NEXT_OWNER;
    end
    grantable_next.live = live;
  end

  hmk_tmr_reg #(
      .WIDTH      ($bits(grantable_t)),
      .RESET_VALUE('0)
  ) u_grantable (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (grantable_next),
      .q       (grantable_q),
      .mismatch(grantable_mismatch)
  );

  assign busy       = state_q.busy;
  assign owner      = state_q.owner;
  assign next_valid = state_q.next_valid;
  assign next_owner = state_q.next_owner;

  // The staged allocator also names the requesters that own a VC from the
  // update of this cycle on, so that their flits need not wait for it: a
  // next owner whose VC is released now, and a grant of the previous cycle
  // into a free VC or into the slot of a VC released now. The holders are
  // registered from the next state, so only the release of this cycle is
  // decoded after the flops.
  if (STAGED) begin : g_active
    typedef struct packed {
      logic [NUM_VCS-1:0][REQUESTERS-1:0] waiting;
      logic [REQUESTERS-1:0]              owning;
    } holder_t;

    holder_t holder_q;
    holder_t holder_next;
    logic    holder_mismatch;

    // A pending grant shows as its one-hot pick, one cycle early
    always_comb begin
      for (int r = 0; r < REQUESTERS; r++) begin
        holder_next.owning[r] = 1'b0;
        for (int o = 0; o < NUM_VCS; o++) begin
          holder_next.owning[r] |= (state_next.busy[o]
              && (state_next.owner[o] == REQUESTER_W'(r))) || (taken[o][r] && free[o]);
          holder_next.waiting[o][r] = (state_next.next_valid[o]
              && (state_next.next_owner[o] == REQUESTER_W'(r))) || taken[o][r];
        end
      end
    end

    hmk_tmr_reg #(
        .WIDTH      ($bits(holder_t)),
        .RESET_VALUE('0)
    ) u_holder (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (1'b1),
        .d       (holder_next),
        .q       (holder_q),
        .mismatch(holder_mismatch)
    );

    always_comb begin
      for (int r = 0; r < REQUESTERS; r++) begin
        active[r] = holder_q.owning[r];
        for (int o = 0; o < NUM_VCS; o++) begin
          active[r] |= release_now[o] && holder_q.waiting[o][r];
        end
      end
    end

    assign corrected = state_mismatch || grantable_mismatch || pending_mismatch || holder_mismatch;
  end else begin : g_owners
    always_comb begin
      for (int r = 0; r < REQUESTERS; r++) begin
        active[r] = 1'b0;
        for (int o = 0; o < NUM_VCS; o++) begin
          active[r] |= state_q.busy[o] && (state_q.owner[o] == REQUESTER_W'(r));
        end
      end
    end

    assign corrected = state_mismatch || grantable_mismatch || pending_mismatch;
  end

endmodule
