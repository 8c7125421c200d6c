// =============================================================================
// hmk_fault_chk.sv
// Assertions for hmk_fault
// =============================================================================

module hmk_fault_chk
  import hmk_pkg::*;
#(
    parameter int unsigned MASK_LIMIT     = 16,
    parameter int unsigned RESTART_CYCLES = 16
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              cfg_we,
    input cfg_t                              config_q,
    input logic [NUM_PORTS-1:0]              link_up,
    input logic [NUM_PORTS-1:0]              link_dead,
    input logic [NUM_PORTS-1:0]              port_restart,
    input logic [NUM_PORTS-1:0]              port_reenable,
    input logic [NUM_PORTS-1:0]              port_masked,
    input logic [NUM_PORTS-1:0]              port_restarting,
    input logic [NUM_PORTS-1:0]              live_q,
    input logic [NUM_PORTS-1:0]              vc0_closing,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0] restart,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0] truncate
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

  // Configuration moves only on a write
  a_config_stable :
  assert property (!cfg_we |=> $stable(config_q));

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_port
    // Dead link masked in time
    a_mask_in_time :
    assert property (link_dead[p] |-> ##[1:MASK_LIMIT] !live_q[p]);

    // Mask holds until re-enabled with the link up
    a_mask_holds :
    assert property (port_masked[p] && !(port_reenable[p] && link_up[p]) |=> port_masked[p]);

    // Live only when enabled, up and unmasked
    a_live :
    assert property (live_q[p] |-> $past(config_q.port_enable[p] && link_up[p] && !port_masked[p]));

    // A live change has closed its group by the time it takes effect
    a_group_closed :
    assert property ($past(checking) && live_q[p] != $past(live_q[p])
        |-> vc0_closing[$past(config_q.link_group[p])]);

    // Restart window length
    a_restart :
    assert property (port_restart[p] |=> port_restarting[p] [* RESTART_CYCLES]);
  end

  // Port 0 has no link, so nothing masks or restarts it
  logic unused_port_zero;
  assign unused_port_zero = link_dead[0] ^ port_restart[0] ^ port_reenable[0];

  a_port_zero_state :
  assert property (link_up[0] && !port_masked[0] && !port_restarting[0]);

  // Port 0 follows its enable alone
  a_port_zero :
  assert property ($past(checking) |-> live_q[0] == $past(config_q.port_enable[0]));

  // Truncation only after a cycle without a restart of the timer
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_timer
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      a_truncate :
      assert property (truncate[p][v] |-> $past(!restart[p][v]));
    end
  end

endmodule
