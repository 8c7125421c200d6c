// =============================================================================
// hmk_route_chk.sv
// Route result and lookup handshake checks
// =============================================================================

module hmk_route_chk #(
    parameter int unsigned PORT = 0
) (
    input logic                                                             clk,
    input logic                                                             rst_n,
    input logic                [hmk_pkg::NUM_VCS-1:0]                       front_valid,
    input hmk_pkg::flit_word_t [hmk_pkg::NUM_VCS-1:0]                       front_word,
    input logic                [hmk_pkg::NUM_VCS-1:0]                       abort,
    input logic                                                             pop,
    input logic                [   hmk_pkg::VC_W-1:0]                       pop_vc,
    input logic                                                             discard,
    input logic                [   hmk_pkg::VC_W-1:0]                       discard_vc,
    input logic                [hmk_pkg::NUM_VCS-1:0]                       valid,
    input logic                [hmk_pkg::NUM_VCS-1:0][hmk_pkg::NUM_VCS-1:0] vc_mask,
    input hmk_pkg::rewrite_t   [hmk_pkg::NUM_VCS-1:0]                       rewrite,
    input logic                [hmk_pkg::NUM_VCS-1:0]                       ack,
    input logic                [hmk_pkg::NUM_VCS-1:0]                       hold,
    input logic                                                             lookup_req,
    input logic                [   hmk_pkg::VC_W-1:0]                       lookup_vc,
    input logic                                                             lookup_early,
    input logic                [hmk_pkg::NUM_VCS-1:0]                       front_empty,
    input logic                                                             rsp_valid,
    input logic                [   hmk_pkg::VC_W-1:0]                       rsp_vc,
    input logic                [hmk_pkg::NUM_VCS-1:0]                       idle,
    input logic                [hmk_pkg::NUM_VCS-1:0]                       awaiting,
    input logic                [hmk_pkg::NUM_VCS-1:0]                       dropping,
    input logic                [hmk_pkg::NUM_VCS-1:0]                       withdraw,
    input logic                [                  3:0][hmk_pkg::NUM_PORTS-1:0] adaptive_set,
    input logic                [                  3:0][hmk_pkg::NUM_PORTS-1:0] adaptive_best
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
  // Head at the front
  // ---------------------------------------------------------------------------

  // A head stays at the front from the cycle it is seen until it is popped,
  // discarded or aborted. Staging can drop valid for a syndrome or in the
  // first cycle of a clear while the head is still there, so the shadow
  // keeps the head word across those cycles.
  logic                [NUM_VCS-1:0] present_q;
  hmk_pkg::flit_word_t [NUM_VCS-1:0] head_q;
  logic                [NUM_VCS-1:0] front_head;
  logic                [NUM_VCS-1:0] leaves;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      front_head[v] = front_valid[v] && (front_word[v].flit.kind == KIND_HEAD
          || front_word[v].flit.kind == KIND_SINGLE);
      leaves[v] = abort[v] || (pop && pop_vc == VC_W'(v)) || (discard && discard_vc == VC_W'(v));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      present_q <= '0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (leaves[v]) begin
          present_q[v] <= 1'b0;
        end else if (front_head[v] && !present_q[v]) begin
          present_q[v] <= 1'b1;
          head_q[v]    <= front_word[v];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    ack_needs_valid :
    assert property (@(posedge clk) disable iff (!checking) ack[v] |-> valid[v])
    else $error("route %0d vc %0d: ack without a route", PORT, v);

    valid_needs_head :
    assert property (@(posedge clk) disable iff (!checking)
        valid[v] |-> !abort[v] && (front_head[v] || present_q[v]))
    else $error("route %0d vc %0d: route without a head at the front", PORT, v);

    valid_same_head :
    assert property (@(posedge clk) disable iff (!checking)
        valid[v] && present_q[v] && front_valid[v] |-> front_word[v] == head_q[v])
    else $error("route %0d vc %0d: route kept for a head that was replaced", PORT, v);

    consumed_on_ack :
    assert property (@(posedge clk) disable iff (!checking) ack[v] |=> !valid[v])
    else $error("route %0d vc %0d: route still valid after ack", PORT, v);

    // Only a VC0 offer to a port that stopped being live in a closed group
    // is withdrawn
    kept_until_taken :
    assert property (@(posedge clk) disable iff (!checking)
        valid[v] && !ack[v] && !abort[v] && !(pop && pop_vc == VC_W'(v)) && !withdraw[v]
        |=> valid[v] || dropping[v] || abort[v])
    else $error("route %0d vc %0d: route withdrawn", PORT, v);

    legal_mask :
    assert property (@(posedge clk) disable iff (!checking)
        valid[v] |-> vc_mask[v] inside {4'b0001, 4'b0010, 4'b1100, NUM_VCS'(1) << v})
    else $error("route %0d vc %0d: illegal VC mask %b", PORT, v, vc_mask[v]);

    misroute_adaptive :
    assert property (@(posedge clk) disable iff (!checking)
        valid[v] && rewrite[v].set_misroute |-> vc_mask[v] == 4'b1100)
    else $error("route %0d vc %0d: misroute outside the adaptive class", PORT, v);

    control_stays :
    assert property (@(posedge clk) disable iff (!checking)
        valid[v] && v == VC_CONTROL |-> vc_mask[v] == 4'b0001)
    else $error("route %0d: VC0 head left VC0", PORT);
  end

  // ---------------------------------------------------------------------------
  // Cost-order pick
  // ---------------------------------------------------------------------------

  // The minimal and non-minimal best port of VC2 (index 0 and 1) and VC3
  // (index 2 and 3) must be one candidate of its set before it is encoded,
  // also when an upset in the order matrix leaves several candidates best
  for (genvar k = 0; k < 4; k++) begin : g_pick
    best_onehot :
    assert property (@(posedge clk) disable iff (!checking)
        adaptive_set[k] != '0 |-> $onehot(adaptive_best[k]))
    else $error("route %0d: best port vector %b is not one-hot", PORT, adaptive_best[k]);

    best_in_set :
    assert property (@(posedge clk) disable iff (!checking)
        (adaptive_best[k] & ~adaptive_set[k]) == '0)
    else $error("route %0d: best port vector %b outside the set %b", PORT, adaptive_best[k],
                adaptive_set[k]);
  end

  // ---------------------------------------------------------------------------
  // Lookup and discard
  // ---------------------------------------------------------------------------

  // An early lookup starts from the receive register, before its head can
  // be at the front, and only for a VC with nothing in the buffer
  request_needs_head :
  assert property (@(posedge clk) disable iff (!checking)
      lookup_req && !lookup_early |-> front_valid[lookup_vc])
  else $error("route %0d: lookup without a head at the front", PORT);

  early_needs_empty_vc :
  assert property (@(posedge clk) disable iff (!checking)
      lookup_req && lookup_early |-> front_empty[lookup_vc])
  else $error("route %0d: early lookup for a VC that holds flits", PORT);

  request_from_idle :
  assert property (@(posedge clk) disable iff (!checking) lookup_req |-> idle[lookup_vc])
  else $error("route %0d: lookup for a VC that is not idle", PORT);

  response_expected :
  assert property (@(posedge clk) disable iff (!checking) rsp_valid |-> awaiting[rsp_vc])
  else $error("route %0d: unexpected lookup response", PORT);

  discard_from_drop :
  assert property (@(posedge clk) disable iff (!checking) discard |-> dropping[discard_vc])
  else $error("route %0d: discard without a drop decision", PORT);

  hold_needs_head :
  assert property (@(posedge clk) disable iff (!checking) hold[VC_CONTROL] |-> front_head[VC_CONTROL])
  else $error("route %0d: VC0 hold without a head at the front", PORT);

  hold_control_only :
  assert property (@(posedge clk) disable iff (!checking) hold[NUM_VCS-1:1] == '0)
  else $error("route %0d: hold on a bulk VC", PORT);

endmodule
