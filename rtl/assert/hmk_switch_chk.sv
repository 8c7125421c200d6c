// =============================================================================
// hmk_switch_chk.sv
// Switch core invariants
// =============================================================================

module hmk_switch_chk #(
    parameter  int unsigned NUM_PORTS   = hmk_pkg::NUM_PORTS,
    localparam int unsigned REQUESTERS  = NUM_PORTS * hmk_pkg::NUM_VCS,
    localparam int unsigned REQUESTER_W = $clog2(REQUESTERS)
) (
    input logic                                                         clk,
    input logic                                                         rst_n,
    input logic [ NUM_PORTS-1:0]                                        pop,
    input logic [ NUM_PORTS-1:0][hmk_pkg::NUM_VCS-1:0]                  front_valid,
    input logic [ NUM_PORTS-1:0][   hmk_pkg::VC_W-1:0]                  pop_vc,
    input logic [ NUM_PORTS-1:0]                                        spend,
    input logic [ NUM_PORTS-1:0][hmk_pkg::NUM_VCS-1:0]                  available,
    input logic [ NUM_PORTS-1:0][   hmk_pkg::VC_W-1:0]                  grant_vc,
    input logic [ NUM_PORTS-1:0][       NUM_PORTS-1:0]                  select,
    input logic [ NUM_PORTS-1:0]                                        release_valid,
    input hmk_pkg::flit_word_t [NUM_PORTS-1:0][hmk_pkg::NUM_VCS-1:0]     front_word,
    input logic [REQUESTERS-1:0]                                        allocated,
    input logic [REQUESTERS-1:0][ hmk_pkg::PORT_W-1:0]                  allocated_port,
    input logic [REQUESTERS-1:0][   hmk_pkg::VC_W-1:0]                  allocated_vc,
    input logic [ NUM_PORTS-1:0][hmk_pkg::NUM_VCS-1:0]                  va_busy,
    input logic [ NUM_PORTS-1:0][hmk_pkg::NUM_VCS-1:0][REQUESTER_W-1:0] va_owner,
    input logic [ NUM_PORTS-1:0][hmk_pkg::NUM_VCS-1:0]                  va_next_valid,
    input logic [ NUM_PORTS-1:0][hmk_pkg::NUM_VCS-1:0][REQUESTER_W-1:0] va_next_owner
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
  // Output VC ownership
  // ---------------------------------------------------------------------------

  // Every allocation record must match the owner or the next owner held by
  // its output, which also rules out three records on one output VC.
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_record
    assert property (@(posedge clk) disable iff (!checking)
        allocated[r] |-> (va_busy[allocated_port[r]][allocated_vc[r]]
                       && (va_owner[allocated_port[r]][allocated_vc[r]] == REQUESTER_W'(r)))
                      || (va_next_valid[allocated_port[r]][allocated_vc[r]]
                       && (va_next_owner[allocated_port[r]][allocated_vc[r]] == REQUESTER_W'(r))))
    else $error("hmk_switch_chk: requester %0d holds an output VC it does not own", r);
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_output
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      logic [REQUESTERS-1:0] holders;
      always_comb begin
        for (int r = 0; r < REQUESTERS; r++) begin
          holders[r] = allocated[r] && (allocated_port[r] == PORT_W'(o))
              && (allocated_vc[r] == VC_W'(v));
        end
      end
      assert property (@(posedge clk) disable iff (!checking) $countones(holders) <= 2)
      else
        $error("hmk_switch_chk: output %0d VC %0d has more than an owner and a next owner", o, v);

      assert property (@(posedge clk) disable iff (!checking)
          va_next_valid[o][v] |-> va_busy[o][v] && (va_next_owner[o][v] != va_owner[o][v]))
      else $error("hmk_switch_chk: output %0d VC %0d next owner without an owner", o, v);
    end

    // Only the owner of an output VC sends on it. A sender may win on a grant
    // or a handoff that the owner state shows from the next cycle on.
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_sender
      logic             sent_q;
      logic [VC_W-1:0]  sent_vc_q;
      logic [VC_W-1:0]  sent_input_vc_q;

      always_ff @(posedge clk) begin
        sent_q          <= checking && select[o][p];
        sent_vc_q       <= grant_vc[o];
        sent_input_vc_q <= pop_vc[p];
      end

      assert property (@(posedge clk) disable iff (!checking)
          sent_q |-> va_busy[o][sent_vc_q]
                  && (va_owner[o][sent_vc_q] == REQUESTER_W'(p * NUM_VCS + int'(sent_input_vc_q))))
      else $error("hmk_switch_chk: input %0d sent on output %0d without owning its VC", p, o);
    end

    // A VC is released in the cycle after the flit that wins the output ends
    // its packet, as the staging register shows it in the grant cycle
    logic end_granted;
    logic end_granted_q;
    always_comb begin
      end_granted = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (select[o][p]) begin
          end_granted = front_word[p][pop_vc[p]].flit.kind inside {KIND_TAIL, KIND_SINGLE,
                                                                     KIND_ERROR};
        end
      end
    end

    always_ff @(posedge clk) begin
      end_granted_q <= checking && end_granted;
    end

    assert property (@(posedge clk) disable iff (!checking) release_valid[o] |-> end_granted_q)
    else $error("hmk_switch_chk: output %0d released its VC without an end flit", o);

    assert property (@(posedge clk) disable iff (!checking) end_granted_q |-> release_valid[o])
    else $error("hmk_switch_chk: output %0d sent an end flit without a release", o);

    // One grant per output, and a spend only with a credit
    assert property (@(posedge clk) disable iff (!checking) $onehot0(select[o]))
    else $error("hmk_switch_chk: output %0d granted twice", o);

    assert property (@(posedge clk) disable iff (!checking) spend[o] |-> available[o][grant_vc[o]])
    else $error("hmk_switch_chk: output %0d spent without a credit", o);

    assert property (@(posedge clk) disable iff (!checking) spend[o] |-> (|select[o]))
    else $error("hmk_switch_chk: output %0d spent without a grant", o);
  end

  // ---------------------------------------------------------------------------
  // Input grants
  // ---------------------------------------------------------------------------

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_input
    logic [NUM_PORTS-1:0] column;
    always_comb begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        column[o] = select[o][p];
      end
    end

    assert property (@(posedge clk) disable iff (!checking) $onehot0(column))
    else $error("hmk_switch_chk: input %0d granted to two outputs", p);

    assert property (@(posedge clk) disable iff (!checking) pop[p] == (|column))
    else $error("hmk_switch_chk: input %0d pop does not match its grant", p);

    assert property (@(posedge clk) disable iff (!checking) pop[p] |-> front_valid[p][pop_vc[p]])
    else $error("hmk_switch_chk: input %0d popped an empty VC", p);
  end

endmodule
