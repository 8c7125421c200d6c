// =============================================================================
// hmk_vcalloc_chk.sv
// Output VC grant and ownership checks
// =============================================================================

module hmk_vcalloc_chk #(
    parameter  int unsigned REQUESTERS  = hmk_pkg::NUM_PORTS * hmk_pkg::NUM_VCS,
    parameter  bit          ABORT_BY_VC = 1'b0,
    parameter  bit          STAGED      = 1'b0,
    localparam int unsigned REQUESTER_W = $clog2(REQUESTERS)
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic [      REQUESTERS-1:0]                       request,
    input logic [      REQUESTERS-1:0][hmk_pkg::NUM_VCS-1:0] vc_mask,
    input logic [      REQUESTERS-1:0]                       abort,
    input logic [      REQUESTERS-1:0][   hmk_pkg::VC_W-1:0] abort_vc,
    input logic [hmk_pkg::NUM_VCS-1:0]                       available,
    input logic                                              release_valid,
    input logic [   hmk_pkg::VC_W-1:0]                       release_vc,
    input logic [      REQUESTERS-1:0]                       grant,
    input logic [      REQUESTERS-1:0][   hmk_pkg::VC_W-1:0] grant_vc,
    input logic [hmk_pkg::NUM_VCS-1:0]                       pending_valid,
    input logic [hmk_pkg::NUM_VCS-1:0]                       pending_free,
    input logic [hmk_pkg::NUM_VCS-1:0][     REQUESTER_W-1:0] pending_requester,
    input logic [      REQUESTERS-1:0]                       active,
    input logic [hmk_pkg::NUM_VCS-1:0]                       busy,
    input logic [hmk_pkg::NUM_VCS-1:0][     REQUESTER_W-1:0] owner,
    input logic [hmk_pkg::NUM_VCS-1:0]                       next_valid,
    input logic [hmk_pkg::NUM_VCS-1:0][     REQUESTER_W-1:0] next_owner
);

  // Checks start after a reset of two cycles or more, because state is
  // random before it and the synchronizer output can glitch at power-up
  logic reset_low = 1'b0;
  logic reset_seen = 1'b0;
  logic checking;

  always @(posedge clk) begin
    reset_low <= !rst_n;
    if (!rst_n && reset_low) reset_seen <= 1'b1;
  end

  assign checking = rst_n && reset_seen;

  import hmk_pkg::*;

  // ---------------------------------------------------------------------------
  // Grants
  // ---------------------------------------------------------------------------

  // The staged allocator grants against the state after this cycle's
  // release and grant, so a VC released now counts as free or with an empty
  // slot, and a VC granted as free counts as busy with an empty slot
  logic [NUM_VCS-1:0] released_now;
  logic [NUM_VCS-1:0] busy_after;
  logic [NUM_VCS-1:0] next_after;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      released_now[v] = STAGED && release_valid && (release_vc == VC_W'(v));
      busy_after[v]   = (busy[v] && !(released_now[v] && !next_valid[v]))
          || (STAGED && pending_valid[v] && (pending_free[v] || released_now[v]));
      next_after[v] = next_valid[v] && !released_now[v];
    end
  end

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_requester
    grant_in_mask :
    assert property (@(posedge clk) disable iff (!checking)
        grant[r] |-> request[r] && vc_mask[r][grant_vc[r]])
    else $error("hmk_vcalloc: requester %0d granted VC %0d outside its request", r, grant_vc[r]);

    adaptive_gets_free :
    assert property (@(posedge clk) disable iff (!checking) grant[r] && !$onehot(
        vc_mask[r]
    ) |-> !busy_after[grant_vc[r]])
    else $error("hmk_vcalloc: adaptive requester %0d granted busy VC %0d", r, grant_vc[r]);

    busy_into_open_slot :
    assert property (@(posedge clk) disable iff (!checking)
        grant[r] && busy_after[grant_vc[r]] |-> !next_after[grant_vc[r]])
    else
      $error(
          "hmk_vcalloc: requester %0d granted VC %0d with a full next-owner slot", r, grant_vc[r]
      );

    free_needs_credit :
    assert property (@(posedge clk) disable iff (!checking)
        grant[r] && !busy_after[grant_vc[r]] |-> available[grant_vc[r]])
    else $error("hmk_vcalloc: requester %0d granted VC %0d without a credit", r, grant_vc[r]);
  end

  // ---------------------------------------------------------------------------
  // Active requesters
  // ---------------------------------------------------------------------------

  // The staged allocator registers its active flags a cycle ahead, so they
  // are checked against the owner state, the pending grants and the release
  // of this cycle
  logic [REQUESTERS-1:0] active_expected;

  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      active_expected[r] = 1'b0;
      for (int v = 0; v < NUM_VCS; v++) begin
        active_expected[r] |= busy[v] && (owner[v] == REQUESTER_W'(r));
        active_expected[r] |= released_now[v] && next_valid[v]
            && (next_owner[v] == REQUESTER_W'(r));
        active_expected[r] |= STAGED && pending_valid[v]
            && (pending_requester[v] == REQUESTER_W'(r))
            && (pending_free[v] || released_now[v]);
      end
    end
  end

  active_from_owners :
  assert property (@(posedge clk) disable iff (!checking) active == active_expected)
  else
    $error("hmk_vcalloc: active flags %h differ from the owner state %h", active, active_expected);

  // ---------------------------------------------------------------------------
  // Holders
  // ---------------------------------------------------------------------------

  logic [NUM_VCS-1:0][REQUESTERS-1:0] granted;
  // Read only by the single-holder check, which the large build leaves out
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_VCS-1:0][REQUESTERS-1:0] held;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      granted[v] = '0;
      held[v]    = '0;
      for (int r = 0; r < REQUESTERS; r++) begin
        granted[v][r] = grant[r] && (grant_vc[r] == VC_W'(v));
      end
      if (busy[v]) held[v][owner[v]] = 1'b1;
      if (next_valid[v]) held[v][next_owner[v]] = 1'b1;
    end
  end

  function automatic logic aborted_at(input logic [REQUESTER_W-1:0] requester,
                                      input logic [VC_W-1:0] vc);
    return abort[requester] && (!ABORT_BY_VC || (abort_vc[requester] == vc));
  endfunction

  // Previous cycle, and the grant that the state shows now, which is two
  // cycles old in the staged allocator
  logic [NUM_VCS-1:0][ REQUESTERS-1:0] granted_q;
  logic [NUM_VCS-1:0][ REQUESTERS-1:0] granted_qq;
  logic [NUM_VCS-1:0][ REQUESTERS-1:0] granted_shown;
  logic [NUM_VCS-1:0]                  busy_q;
  logic [NUM_VCS-1:0][REQUESTER_W-1:0] owner_q;
  logic [NUM_VCS-1:0]                  next_valid_q;
  logic [NUM_VCS-1:0][REQUESTER_W-1:0] next_owner_q;
  logic [NUM_VCS-1:0]                  kept_q;
  logic [NUM_VCS-1:0]                  handed_q;
  logic [NUM_VCS-1:0]                  dropped_q;
  logic                                past_q;

  always_ff @(posedge clk) begin
    past_q       <= checking;
    granted_q    <= granted;
    granted_qq   <= granted_q;
    busy_q       <= busy;
    owner_q      <= owner;
    next_valid_q <= next_valid;
    next_owner_q <= next_owner;
    for (int v = 0; v < NUM_VCS; v++) begin
      kept_q[v] <= busy[v] && !(release_valid && release_vc == VC_W'(v)) && !aborted_at(
          owner[v], VC_W'(v)
      );
      handed_q[v] <= busy[v] && release_valid && release_vc == VC_W'(v) && next_valid[v]
          && !aborted_at(
          next_owner[v], VC_W'(v)
      );
      dropped_q[v] <= busy[v] && release_valid && release_vc == VC_W'(v) && next_valid[v]
          && aborted_at(
          next_owner[v], VC_W'(v)
      );
    end
  end

  assign granted_shown = STAGED ? granted_qq : granted_q;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    one_grant :
    assert property (@(posedge clk) disable iff (!checking) $onehot0(granted[v]))
    else $error("hmk_vcalloc: VC %0d granted twice in a cycle", v);

    next_differs :
    assert property (@(posedge clk) disable iff (!checking)
        next_valid[v] |-> busy[v] && next_owner[v] != owner[v])
    else $error("hmk_vcalloc: VC %0d next owner without a different owner", v);

    // Where aborts name their VC, an input VC may hold one VC per packet,
    // and the switch checker ties each holder to its packet instead
    if (!ABORT_BY_VC) begin : g_single_holder
      for (genvar w = v + 1; w < NUM_VCS; w++) begin : g_other
        one_vc_each :
        assert property (@(posedge clk) disable iff (!checking) (held[v] & held[w]) == '0)
        else $error("hmk_vcalloc: a requester holds VC %0d and VC %0d", v, w);
      end
    end

    owner_kept :
    assert property (@(posedge clk) disable iff (!checking || !past_q)
        kept_q[v] |-> busy[v] && owner[v] == owner_q[v])
    else $error("hmk_vcalloc: VC %0d lost its owner without a release or abort", v);

    next_takes_over :
    assert property (@(posedge clk) disable iff (!checking || !past_q)
        handed_q[v] |-> busy[v] && owner[v] == next_owner_q[v])
    else $error("hmk_vcalloc: VC %0d not handed to its next owner", v);

    // The abort wins over the promotion
    aborted_next_not_promoted :
    assert property (@(posedge clk) disable iff (!checking || !past_q)
        dropped_q[v] |-> !(busy[v] && owner[v] == next_owner_q[v]))
    else $error("hmk_vcalloc: VC %0d promoted a next owner aborted in the release cycle", v);

    owner_from_grant :
    assert property (@(posedge clk) disable iff (!checking || !past_q)
        busy[v] && !(busy_q[v] && owner[v] == owner_q[v])
            && !(next_valid_q[v] && owner[v] == next_owner_q[v])
        |-> granted_shown[v][owner[v]])
    else $error("hmk_vcalloc: VC %0d owned by %0d without a grant", v, owner[v]);

    next_from_grant :
    assert property (@(posedge clk) disable iff (!checking || !past_q)
        next_valid[v] && !(next_valid_q[v] && next_owner[v] == next_owner_q[v])
        |-> granted_shown[v][next_owner[v]])
    else $error("hmk_vcalloc: VC %0d next owner %0d without a grant", v, next_owner[v]);
  end

endmodule
