// =============================================================================
// hmk_table_chk.sv
// Route table lookup and access checks
// =============================================================================

module hmk_table_chk #(
    parameter int unsigned GROUP = 0,
    parameter int unsigned PORTS = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic [PORTS-1:0] port_req,
    input logic [PORTS-1:0] port_gnt,
    input logic [PORTS-1:0] granted_q,
    input logic [PORTS-1:0] rsp_valid,
    input logic [PORTS-1:0] rsp_cancel,
    input logic [      1:0] bank_grants,
    input logic             access_req,
    input logic             access_busy,
    input logic             access_done,
    input logic             clone_active,
    input logic             clone_done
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

  // ---------------------------------------------------------------------------
  // Lookup handshake
  // ---------------------------------------------------------------------------

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    grant_requested :
    assert property (@(posedge clk) disable iff (!checking) port_gnt[p] |-> port_req[p])
    else $error("table %0d port %0d: grant without request", GROUP, p);

    grant_spaced :
    assert property (@(posedge clk) disable iff (!checking) !(port_gnt[p] && granted_q[p]))
    else $error("table %0d port %0d: grants in consecutive cycles", GROUP, p);

    response_timed :
    assert property (@(posedge clk) disable iff (!checking) port_gnt[p] |-> ##2 rsp_valid[p])
    else $error("table %0d port %0d: no response two cycles after the grant", GROUP, p);

    correction_follows :
    assert property (@(posedge clk) disable iff (!checking)
        rsp_valid[p] && rsp_cancel[p] |=> rsp_valid[p] && !rsp_cancel[p])
    else $error("table %0d port %0d: cancel without a corrected response", GROUP, p);

    response_caused :
    assert property (@(posedge clk) disable iff (!checking) rsp_valid[p] |-> $past(
        port_gnt[p], 2
    ) || $past(
        rsp_valid[p] && rsp_cancel[p]
    ))
    else $error("table %0d port %0d: response without a lookup", GROUP, p);
  end

  // The bank arbiters each grant at most once, and a port asks one bank
  bank_grant_count :
  assert property (@(posedge clk) disable iff (!checking) $countones(port_gnt) == int'(bank_grants))
  else $error("table %0d: grants and bank grants differ", GROUP);

  // ---------------------------------------------------------------------------
  // Management access
  // ---------------------------------------------------------------------------

  request_while_idle :
  assert property (@(posedge clk) disable iff (!checking) access_req |-> !access_busy)
  else $error("table %0d: access request while busy", GROUP);

  done_not_busy :
  assert property (@(posedge clk) disable iff (!checking) access_done |-> !access_busy)
  else $error("table %0d: done while busy", GROUP);

  clone_ends_with_event :
  assert property (@(posedge clk) disable iff (!checking) $fell(clone_active) |-> clone_done)
  else $error("table %0d: clone walk ended without clone_done", GROUP);

  clone_event_at_end :
  assert property (@(posedge clk) disable iff (!checking) clone_done |-> $fell(clone_active))
  else $error("table %0d: clone_done while the walk runs", GROUP);

endmodule
