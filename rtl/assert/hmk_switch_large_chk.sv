// =============================================================================
// hmk_switch_large_chk.sv
// Large-build switch core invariants
// =============================================================================

module hmk_switch_large_chk #(
    localparam int unsigned NUM_PORTS    = hmk_pkg::NUM_PORTS,
    localparam int unsigned NUM_VCS      = hmk_pkg::NUM_VCS,
    localparam int unsigned COLUMNS      = NUM_PORTS / hmk_pkg::GROUP_SIZE,
    localparam int unsigned REQUESTERS   = NUM_PORTS * NUM_VCS,
    localparam int unsigned REQUESTER_W  = $clog2(REQUESTERS),
    localparam int unsigned SLOT_COUNT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] pop,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0] front_valid,
    input logic [NUM_PORTS-1:0][hmk_pkg::VC_W-1:0] pop_vc,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0] is_end,
    input logic [NUM_PORTS-1:0] release_valid,
    input logic [NUM_PORTS-1:0][hmk_pkg::VC_W-1:0] release_vc,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][SLOT_COUNT_W-1:0] target_slots,
    input logic [NUM_PORTS-1:0][COLUMNS-1:0][NUM_VCS-1:0][SLOT_COUNT_W-1:0] slots,
    input logic [REQUESTERS-1:0] allocated,
    input logic [REQUESTERS-1:0][hmk_pkg::PORT_W-1:0] allocated_port,
    input logic [REQUESTERS-1:0][hmk_pkg::VC_W-1:0] allocated_vc,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0] va_busy,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][REQUESTER_W-1:0] va_owner,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0] va_next_valid,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][REQUESTER_W-1:0] va_next,
    input logic [NUM_PORTS-1:0] dead,
    input logic [NUM_PORTS-1:0] launch_valid,
    input logic [NUM_PORTS-1:0][hmk_pkg::PORT_W-1:0] launch_port,
    input logic [NUM_PORTS-1:0] launch_error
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
  // Output VC ownership
  // ---------------------------------------------------------------------------

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_record
    assert property (@(posedge clk) disable iff (!checking)
        allocated[r] |-> va_busy[allocated_port[r]][allocated_vc[r]]
                      && ((va_owner[allocated_port[r]][allocated_vc[r]] == REQUESTER_W'(r))
                          || (va_next_valid[allocated_port[r]][allocated_vc[r]]
                              && (va_next[allocated_port[r]][allocated_vc[r]] == REQUESTER_W'(r)))))
    else $error("hmk_switch_large_chk: requester %0d holds an output VC it neither owns nor follows",
                r);
  end

  // ---------------------------------------------------------------------------
  // Owners backed by a packet
  // ---------------------------------------------------------------------------

  // Every owner and next owner of an output VC is a packet that still holds
  // its allocation record, or one whose end flit has left the input and not
  // yet released the VC. A next owner aborted in the release cycle of its
  // owner must therefore never be promoted.
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] busy_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][REQUESTER_W-1:0] owner_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] next_valid_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][REQUESTER_W-1:0] next_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] released_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] owner_sent_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] next_sent_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] owner_carry;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] next_carry;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] owner_sent;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] next_sent;
  logic past_q;

  function automatic logic ends_now(input logic [REQUESTER_W-1:0] requester,
                                    input logic [hmk_pkg::PORT_W-1:0] port,
                                    input logic [hmk_pkg::VC_W-1:0] vc);
    logic [hmk_pkg::PORT_W-1:0] input_port;
    logic [hmk_pkg::VC_W-1:0]   input_vc;
    input_port = requester[REQUESTER_W-1:hmk_pkg::VC_W];
    input_vc   = requester[hmk_pkg::VC_W-1:0];
    return pop[input_port] && (pop_vc[input_port] == input_vc)
        && is_end[input_port][input_vc] && allocated[requester]
        && (allocated_port[requester] == port)
        && (allocated_vc[requester] == vc);
  endfunction

  function automatic logic backed(input logic [REQUESTER_W-1:0] requester,
                                  input logic [hmk_pkg::PORT_W-1:0] port,
                                  input logic [hmk_pkg::VC_W-1:0] vc);
    return allocated[requester] && (allocated_port[requester] == port)
        && (allocated_vc[requester] == vc);
  endfunction

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (released_q[o][v]) begin
          owner_carry[o][v] = next_valid_q[o][v] && (va_owner[o][v] == next_q[o][v])
              && next_sent_q[o][v];
        end else if (busy_q[o][v] && (va_owner[o][v] == owner_q[o][v])) begin
          owner_carry[o][v] = owner_sent_q[o][v];
        end else begin
          owner_carry[o][v] = next_valid_q[o][v] && (va_owner[o][v] == next_q[o][v])
              && next_sent_q[o][v];
        end
        owner_carry[o][v] = owner_carry[o][v] && va_busy[o][v];
        next_carry[o][v] = va_next_valid[o][v] && next_valid_q[o][v]
            && (va_next[o][v] == next_q[o][v]) && next_sent_q[o][v];
        owner_sent[o][v] = owner_carry[o][v] || (va_busy[o][v] && ends_now(va_owner[o][v], hmk_pkg::PORT_W'(o), hmk_pkg::VC_W'(v)));
        next_sent[o][v] = next_carry[o][v]
            || (va_next_valid[o][v] && ends_now(va_next[o][v], hmk_pkg::PORT_W'(o), hmk_pkg::VC_W'(v)));
      end
    end
  end

  always_ff @(posedge clk) begin
    past_q       <= checking;
    busy_q       <= va_busy;
    owner_q      <= va_owner;
    next_valid_q <= va_next_valid;
    next_q       <= va_next;
    owner_sent_q <= owner_sent;
    next_sent_q  <= next_sent;
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        released_q[o][v] <= release_valid[o] && (release_vc[o] == hmk_pkg::VC_W'(v));
      end
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_owner
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      assert property (@(posedge clk) disable iff (!checking || !past_q)
          va_busy[o][v] |-> backed(va_owner[o][v], hmk_pkg::PORT_W'(o), hmk_pkg::VC_W'(v)) || owner_carry[o][v])
      else $error("hmk_switch_large_chk: port %0d vc %0d owned by %0d with no packet behind it",
                  o, v, va_owner[o][v]);

      assert property (@(posedge clk) disable iff (!checking || !past_q)
          va_next_valid[o][v] |-> backed(va_next[o][v], hmk_pkg::PORT_W'(o), hmk_pkg::VC_W'(v)) || next_carry[o][v])
      else $error("hmk_switch_large_chk: port %0d vc %0d next owner %0d with no packet behind it",
                  o, v, va_next[o][v]);
    end
  end

  // ---------------------------------------------------------------------------
  // Input stage and subswitch credits
  // ---------------------------------------------------------------------------

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_input
    assert property (@(posedge clk) disable iff (!checking)
        pop[p] |-> front_valid[p][pop_vc[p]] && (target_slots[p][pop_vc[p]] != '0))
    else $error("hmk_switch_large_chk: input %0d launched without a subswitch credit", p);

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
        assert property (@(posedge clk) disable iff (!checking) slots[p][c][v] <= 3'd4)
        else $error("hmk_switch_large_chk: input %0d holds more than four credits", p);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Dead ports
  // ---------------------------------------------------------------------------

  logic [NUM_PORTS-1:0] dead_q;

  always_ff @(posedge clk) dead_q <= dead;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_dead
    assert property (@(posedge clk) disable iff (!checking || !past_q)
        launch_valid[p] && dead_q[launch_port[p]] |-> launch_error[p])
    else $error("hmk_switch_large_chk: input %0d launched a flit toward dead port %0d", p,
                launch_port[p]);
  end

endmodule
