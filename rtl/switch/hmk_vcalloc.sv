// =============================================================================
// hmk_vcalloc.sv
// Output VC allocator of one output port
// =============================================================================

module hmk_vcalloc #(
    parameter  int unsigned PORT        = 0,
    parameter  int unsigned NUM_INPUTS  = hmk_pkg::NUM_PORTS,
    localparam int unsigned REQUESTERS  = NUM_INPUTS * hmk_pkg::NUM_VCS,
    localparam int unsigned REQUESTER_W = $clog2(REQUESTERS)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic [      REQUESTERS-1:0]                       request,
    input  logic [      REQUESTERS-1:0][hmk_pkg::NUM_VCS-1:0] vc_mask,
    input  logic [      REQUESTERS-1:0]                       abort,
    input  logic [hmk_pkg::NUM_VCS-1:0]                       available,
    input  logic                                              live,
    input  logic                                              release_valid,
    input  logic [   hmk_pkg::VC_W-1:0]                       release_vc,
    output logic [      REQUESTERS-1:0]                       eligible,
    output logic [      REQUESTERS-1:0]                       grant,
    output logic [      REQUESTERS-1:0][   hmk_pkg::VC_W-1:0] grant_vc,
    output logic [hmk_pkg::NUM_VCS-1:0]                       busy,
    output logic [hmk_pkg::NUM_VCS-1:0][     REQUESTER_W-1:0] owner
);

  import hmk_pkg::*;

  // Vote mismatches are repaired in place and not counted by this unit
  /* verilator lint_off PINCONNECTEMPTY */

  typedef struct packed {
    logic [NUM_VCS-1:0]                  busy;
    logic [NUM_VCS-1:0][REQUESTER_W-1:0] owner;
  } state_t;

  localparam int unsigned STATE_W = $bits(state_t);

  if (PORT >= hmk_pkg::NUM_PORTS) begin : g_port_check
    $error("hmk_vcalloc: PORT out of range");
  end

  state_t                                  state_q;
  state_t                                  state_next;
  logic   [   NUM_VCS-1:0]                 free;
  logic   [   NUM_VCS-1:0][REQUESTERS-1:0] candidate;
  logic   [   NUM_VCS-1:0][REQUESTERS-1:0] pick;
  logic   [   NUM_VCS-1:0][REQUESTERS-1:0] taken;
  logic   [REQUESTERS-1:0]                 picked_lower;
  logic   [   NUM_VCS-1:0]                 released;

  // ---------------------------------------------------------------------------
  // Candidates per output VC
  // ---------------------------------------------------------------------------

  // A VC with no credit is not handed out, so the speculative switch grant of
  // the winner always finds a credit on the VC it was given. Nothing is
  // granted in reset, because the units around may still show stale fronts.
  assign free = ~state_q.busy & available & {NUM_VCS{live && rst_n}};

  always_comb begin
    for (int o = 0; o < NUM_VCS; o++) begin
      for (int r = 0; r < REQUESTERS; r++) begin
        candidate[o][r] = request[r] && !abort[r] && vc_mask[r][o] && free[o];
      end
    end
  end

  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      eligible[r] = 1'b0;
      for (int o = 0; o < NUM_VCS; o++) begin
        eligible[r] |= candidate[o][r];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Round robin per output VC
  // ---------------------------------------------------------------------------

  // Only VC0-class heads ask for output VC0, so class priority needs no logic
  // here. The adaptive pair arbitrates in parallel, and a requester that wins
  // both keeps the lower VC. The other VC stays free for the next cycle.
  for (genvar o = 0; o < NUM_VCS; o++) begin : g_vc
    hmk_rr_arb #(
        .N(REQUESTERS)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (candidate[o]),
        .advance(|taken[o]),
        .gnt    (pick[o])
    );
  end

  always_comb begin
    picked_lower = '0;
    for (int o = 0; o < NUM_VCS; o++) begin
      taken[o]     = pick[o] & ~picked_lower;
      picked_lower = picked_lower | pick[o];
    end
  end

  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      grant[r]    = 1'b0;
      grant_vc[r] = '0;
      for (int o = 0; o < NUM_VCS; o++) begin
        if (taken[o][r]) begin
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
  // VC at once. An abort releases a VC whose head never left.
  always_comb begin
    for (int o = 0; o < NUM_VCS; o++) begin
      released[o] = (release_valid && (release_vc == VC_W'(o)))
          || (state_q.busy[o] && abort[state_q.owner[o]]);
    end
  end

  always_comb begin
    state_next = state_q;
    for (int o = 0; o < NUM_VCS; o++) begin
      if (|taken[o]) begin
        state_next.busy[o] = 1'b1;
        for (int r = 0; r < REQUESTERS; r++) begin
          if (taken[o][r]) begin
            state_next.owner[o] = REQUESTER_W'(r);
          end
        end
      end
      if (released[o]) begin
        state_next.busy[o] = 1'b0;
      end
    end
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
      .mismatch()
  );

  assign busy  = state_q.busy;
  assign owner = state_q.owner;

endmodule
