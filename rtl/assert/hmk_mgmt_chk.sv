// =============================================================================
// hmk_mgmt_chk.sv
// Assertions for hmk_mgmt
// =============================================================================

module hmk_mgmt_chk
  import hmk_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        apb_rst_n,
    input logic                        psel,
    input logic                        penable,
    input logic                        pready,
    input logic                        grant_apb,
    input logic                        grant_inband,
    input logic                        accept_valid,
    input logic                        decode_valid,
    input logic                        read_valid,
    input logic                        irq,
    input logic                        irq_pending,
    input logic                        response_valid,
    input kind_e                       response_kind,
    input logic  [   NUM_VCS-1:0][6:0] response_sent,
    input logic                        request_valid,
    input logic                        request_ready,
    input logic                        request_credit,
    input logic  [NUM_GROUPS-1:0]      table_req,
    input logic  [NUM_GROUPS-1:0]      table_busy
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

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!checking);

  // A host reset by rst_apb_n leaves its access at once, and PREADY may take
  // any value outside an access phase, so the response of an access accepted
  // before the reset can show with PSEL low. A completion must still answer
  // an access taken from the access phase in progress.
  logic access_taken;

  always @(posedge clk) begin
    if (!rst_n || !apb_rst_n || !psel || pready) begin
      access_taken <= 1'b0;
    end else if (grant_apb) begin
      access_taken <= 1'b1;
    end
  end

  a_ready_in_reset :
  assert property (pready |-> apb_rst_n);

  a_complete_taken :
  assert property (psel && penable && pready |-> access_taken);

  a_grant_in_access :
  assert property (grant_apb |-> psel && penable && apb_rst_n);

  // One access in the engine at a time
  a_one_grant :
  assert property (!(grant_apb && grant_inband));

  a_one_access :
  assert property ($onehot0({accept_valid, decode_valid, read_valid}));

  a_grant_when_free :
  assert property ((grant_apb || grant_inband) |-> !accept_valid && !decode_valid && !read_valid);

  // Level interrupt follows status and enable
  a_irq :
  assert property ($past(checking) |-> irq == $past(irq_pending));

  // Responses are heads and tails within the port 0 buffer
  a_response_kind :
  assert property (response_valid |-> response_kind inside {KIND_HEAD, KIND_TAIL});

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    a_response_credit :
    assert property (response_sent[v] <= 7'(MGMT_VC_RESERVED + MGMT_SHARED_POOL));
  end

  // One credit back for each flit taken from port 0
  a_request_credit :
  assert property (request_valid && request_ready |=> request_credit);

  // Table copies get a command only while idle
  a_table_req :
  assert property ((table_req & table_busy) == '0);

  a_credit_cause :
  assert property (request_credit |-> $past(request_valid && request_ready));

endmodule
