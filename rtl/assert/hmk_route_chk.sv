// =============================================================================
// hmk_route_chk.sv
// Route result and lookup handshake checks
// =============================================================================

module hmk_route_chk #(
    parameter int unsigned PORT = 0
) (
    input logic                                                           clk,
    input logic                                                           rst_n,
    input logic              [hmk_pkg::NUM_VCS-1:0]                       front_valid,
    input logic              [hmk_pkg::NUM_VCS-1:0]                       abort,
    input logic                                                           pop,
    input logic              [   hmk_pkg::VC_W-1:0]                       pop_vc,
    input logic                                                           discard,
    input logic              [   hmk_pkg::VC_W-1:0]                       discard_vc,
    input logic              [hmk_pkg::NUM_VCS-1:0]                       valid,
    input logic              [hmk_pkg::NUM_VCS-1:0][hmk_pkg::NUM_VCS-1:0] vc_mask,
    input hmk_pkg::rewrite_t [hmk_pkg::NUM_VCS-1:0]                       rewrite,
    input logic              [hmk_pkg::NUM_VCS-1:0]                       ack,
    input logic              [hmk_pkg::NUM_VCS-1:0]                       hold,
    input logic                                                           lookup_req,
    input logic              [   hmk_pkg::VC_W-1:0]                       lookup_vc,
    input logic                                                           rsp_valid,
    input logic              [   hmk_pkg::VC_W-1:0]                       rsp_vc,
    input logic              [hmk_pkg::NUM_VCS-1:0]                       idle,
    input logic              [hmk_pkg::NUM_VCS-1:0]                       awaiting,
    input logic              [hmk_pkg::NUM_VCS-1:0]                       dropping
);

  import hmk_pkg::*;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    ack_needs_valid :
    assert property (@(posedge clk) disable iff (!rst_n) ack[v] |-> valid[v])
    else $error("route %0d vc %0d: ack without a route", PORT, v);



    consumed_on_ack :
    assert property (@(posedge clk) disable iff (!rst_n) ack[v] |=> !valid[v])
    else $error("route %0d vc %0d: route still valid after ack", PORT, v);

    kept_until_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[v] && !ack[v] && !abort[v] && !(pop && pop_vc == VC_W'(v))
        |=> valid[v] || dropping[v])
    else $error("route %0d vc %0d: route withdrawn", PORT, v);

    legal_mask :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[v] |-> vc_mask[v] inside {4'b0001, 4'b0010, 4'b1100, NUM_VCS'(1) << v})
    else $error("route %0d vc %0d: illegal VC mask %b", PORT, v, vc_mask[v]);

    misroute_adaptive :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[v] && rewrite[v].set_misroute |-> vc_mask[v] == 4'b1100)
    else $error("route %0d vc %0d: misroute outside the adaptive class", PORT, v);

    control_stays :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[v] && v == VC_CONTROL |-> vc_mask[v] == 4'b0001)
    else $error("route %0d: VC0 head left VC0", PORT);
  end

  // ---------------------------------------------------------------------------
  // Lookup and discard
  // ---------------------------------------------------------------------------

  request_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_req |-> front_valid[lookup_vc])
  else $error("route %0d: lookup without a head at the front", PORT);

  request_from_idle :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_req |-> idle[lookup_vc])
  else $error("route %0d: lookup for a VC that is not idle", PORT);

  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> awaiting[rsp_vc])
  else $error("route %0d: unexpected lookup response", PORT);

  discard_from_drop :
  assert property (@(posedge clk) disable iff (!rst_n) discard |-> dropping[discard_vc])
  else $error("route %0d: discard without a drop decision", PORT);

  hold_control_only :
  assert property (@(posedge clk) disable iff (!rst_n) hold[NUM_VCS-1:1] == '0)
  else $error("route %0d: hold on a bulk VC", PORT);

endmodule
