// =============================================================================
// hmk_subswitch_chk.sv
// Subswitch buffer, holder and output register invariants
// =============================================================================

module hmk_subswitch_chk #(
    parameter  int unsigned DEPTH      = 4,
    parameter  int unsigned HOLD       = 4,
    localparam int unsigned INPUTS     = hmk_pkg::GROUP_SIZE,
    localparam int unsigned REQUESTERS = INPUTS * hmk_pkg::NUM_VCS,
    localparam int unsigned COUNT_W    = $clog2(DEPTH + 1),
    localparam int unsigned HOLD_W     = $clog2(HOLD + 1),
    localparam int unsigned LOCAL_W    = $clog2(hmk_pkg::GROUP_SIZE)
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic [    INPUTS-1:0][hmk_pkg::NUM_VCS-1:0]              write,
    input logic [    INPUTS-1:0][hmk_pkg::NUM_VCS-1:0][COUNT_W-1:0] buffer_count,
    input logic [REQUESTERS-1:0]                                    pop,
    input logic [REQUESTERS-1:0]                                    front_valid,
    input logic [REQUESTERS-1:0]                                    front_error,
    input logic [REQUESTERS-1:0]                                    front_last,
    input logic [    INPUTS-1:0][hmk_pkg::NUM_VCS-1:0][ HOLD_W-1:0] hold,
    input logic [    INPUTS-1:0][hmk_pkg::NUM_VCS-1:0]              assign_credit,
    input logic [    INPUTS-1:0][hmk_pkg::NUM_VCS-1:0][LOCAL_W-1:0] assign_tag,
    input logic [    INPUTS-1:0][hmk_pkg::NUM_VCS-1:0][LOCAL_W-1:0] tag,
    input logic [    INPUTS-1:0][hmk_pkg::NUM_VCS-1:0]              recall,
    input logic [    INPUTS-1:0][hmk_pkg::NUM_VCS-1:0]              spent,
    input logic [    INPUTS-1:0][                 1:0][        1:0] out_count,
    input logic [    INPUTS-1:0][                 1:0]              take,
    input logic [    INPUTS-1:0][                 1:0]              out_push,
    input logic [    INPUTS-1:0][      REQUESTERS-1:0]              grant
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
  // Input buffers
  // ---------------------------------------------------------------------------

  // The input credits allow at most DEPTH flits per buffer, so a write into a
  // full buffer means a credit was counted twice upstream. Such a write would
  // also land on the slot that a grant of this cycle reads in the next one.
  for (genvar i = 0; i < INPUTS; i++) begin : g_input
    for (genvar v = 0; v < hmk_pkg::NUM_VCS; v++) begin : g_vc
      assert property (@(posedge clk) disable iff (!checking) buffer_count[i][v] <= COUNT_W'(DEPTH))
      else $error("hmk_subswitch_chk: buffer %0d.%0d over its depth", i, v);

      assert property (@(posedge clk) disable iff (!checking)
          write[i][v] |-> buffer_count[i][v] < COUNT_W'(DEPTH))
      else $error("hmk_subswitch_chk: write into full buffer %0d.%0d", i, v);
    end
  end

  for (genvar n = 0; n < REQUESTERS; n++) begin : g_front
    logic [INPUTS-1:0] outputs;
    always_comb begin
      for (int j = 0; j < INPUTS; j++) outputs[j] = grant[j][n];
    end

    assert property (@(posedge clk) disable iff (!checking) $onehot0(outputs))
    else $error("hmk_subswitch_chk: buffer front %0d granted to two outputs", n);

    assert property (@(posedge clk) disable iff (!checking) pop[n] |-> front_valid[n])
    else $error("hmk_subswitch_chk: empty buffer front %0d granted", n);

    assert property (@(posedge clk) disable iff (!checking)
        front_valid[n] && front_error[n] |-> front_last[n])
    else $error("hmk_subswitch_chk: error end mark %0d not marked as last", n);
  end

  // ---------------------------------------------------------------------------
  // Holders and output registers
  // ---------------------------------------------------------------------------

  for (genvar j = 0; j < INPUTS; j++) begin : g_output
    assert property (@(posedge clk) disable iff (!checking) $onehot0(grant[j]))
    else $error("hmk_subswitch_chk: output %0d granted twice", j);

    for (genvar v = 0; v < hmk_pkg::NUM_VCS; v++) begin : g_vc
      assert property (@(posedge clk) disable iff (!checking) hold[j][v] <= HOLD_W'(HOLD))
      else $error("hmk_subswitch_chk: holder %0d.%0d over its size", j, v);

      assert property (@(posedge clk) disable iff (!checking)
          spent[j][v] |-> (hold[j][v] != '0) || assign_credit[j][v])
      else $error("hmk_subswitch_chk: holder %0d.%0d spent without a credit", j, v);

      // Credits of two packets never share a holder
      assert property (@(posedge clk) disable iff (!checking)
          assign_credit[j][v] && !recall[j][v] && (hold[j][v] != '0) |-> assign_tag[j][v] == tag[j][v])
      else $error("hmk_subswitch_chk: holder %0d.%0d given a credit of another packet", j, v);
    end

    for (genvar k = 0; k < 2; k++) begin : g_lane
      assert property (@(posedge clk) disable iff (!checking)
          out_push[j][k] && out_count[j][k] == 2'd3 |-> take[j][k])
      else $error("hmk_subswitch_chk: output register %0d.%0d overfilled", j, k);

      assert property (@(posedge clk) disable iff (!checking) take[j][k] |-> out_count[j][k] != '0)
      else $error("hmk_subswitch_chk: empty output register %0d.%0d taken", j, k);
    end
  end

endmodule
