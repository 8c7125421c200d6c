// =============================================================================
// hmk_vcalloc_staged_tb.sv
// Staged VC allocator of the small build against a model
// =============================================================================

module hmk_vcalloc_staged_tb;
  import hmk_pkg::*;

  localparam int unsigned PORT = 5;
  localparam int unsigned NUM_INPUTS = NUM_PORTS;
  localparam int unsigned REQUESTERS = NUM_INPUTS * NUM_VCS;
  localparam int unsigned REQUESTER_W = $clog2(REQUESTERS);
  localparam int unsigned CYCLES = 30000;
  localparam int unsigned WAIT_LIMIT = 2000;
  localparam int unsigned WATCHDOG = 100000;

  typedef enum int {
    IDLE,
    ASKING,
    PENDING,
    QUEUED,
    HOLDING
  } phase_e;

  logic                                   clk;
  logic                                   rst_n;
  logic [REQUESTERS-1:0]                  request;
  logic [REQUESTERS-1:0][    NUM_VCS-1:0] vc_mask;
  logic [REQUESTERS-1:0]                  abort;
  logic [REQUESTERS-1:0][       VC_W-1:0] abort_vc;
  logic [   NUM_VCS-1:0]                  available;
  logic                                   live;
  logic                                   release_valid;
  logic [      VC_W-1:0]                  release_vc;
  logic [REQUESTERS-1:0]                  eligible;
  logic [REQUESTERS-1:0]                  grant;
  logic [REQUESTERS-1:0][       VC_W-1:0] grant_vc;
  logic [   NUM_VCS-1:0]                  busy;
  logic [   NUM_VCS-1:0][REQUESTER_W-1:0] owner;
  logic [   NUM_VCS-1:0]                  next_valid;
  logic [   NUM_VCS-1:0][REQUESTER_W-1:0] next_owner;
  logic [REQUESTERS-1:0]                  active;
  logic                                   corrected;

  hmk_vcalloc #(
      .PORT      (PORT),
      .NUM_INPUTS(NUM_INPUTS),
      .STAGED    (1'b1)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .request      (request),
      .vc_mask      (vc_mask),
      .abort        (abort),
      .abort_vc     (abort_vc),
      .available    (available),
      .live         (live),
      .release_valid(release_valid),
      .release_vc   (release_vc),
      .eligible     (eligible),
      .grant        (grant),
      .grant_vc     (grant_vc),
      .busy         (busy),
      .owner        (owner),
      .next_valid   (next_valid),
      .next_owner   (next_owner),
      .active       (active),
      .corrected    (corrected)
  );

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  // Owner state after the last update, the grant of the last cycle per
  // output VC, one round robin pointer per output VC and the live bit of the
  // last cycle
  bit          model_busy      [NUM_VCS];
  int          model_owner     [NUM_VCS];
  bit          model_next      [NUM_VCS];
  int          model_next_owner[NUM_VCS];
  bit          pending_valid   [NUM_VCS];
  bit          pending_free    [NUM_VCS];
  int          pending_owner   [NUM_VCS];
  int          pointer         [NUM_VCS];
  bit          live_before;

  // Expected outputs of this cycle
  bit          offer_free      [NUM_VCS];
  bit          offer_slot      [NUM_VCS];
  bit          expect_grant    [REQUESTERS];
  int          expect_vc       [REQUESTERS];
  bit          taken           [NUM_VCS];
  int          winner          [NUM_VCS];

  phase_e      phase           [REQUESTERS];
  int          held_vc         [REQUESTERS];
  int unsigned waited          [REQUESTERS];

  int unsigned errors;
  int unsigned grants;
  int unsigned max_wait;
  int unsigned seed;

  // Cases the run must reach
  int unsigned regrant_now;
  int unsigned regrant_slot;
  int unsigned double_wins;
  int unsigned waiting_aborts;
  int unsigned dropped_grants;
  int unsigned handoffs;
  int unsigned turns_passed;

  task automatic fail(input string message);
    errors++;
    if (errors < 10) $display("ERROR @%0t: %s", $time, message);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    #(WATCHDOG * 10);
    $display("TEST FAILED vcalloc_staged: watchdog");
    $fatal(1);
  end

  function automatic bit single_class(input int r);
    return (vc_mask[r] == 4'b0001) || (vc_mask[r] == 4'b0010);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // A requester asks until it is granted, holds no request in the cycle after
  // its grant, and never aborts in the cycle in which its own VC is released
  task automatic drive();
    int holders[$];
    for (int r = 0; r < REQUESTERS; r++) begin
      if (phase[r] == IDLE && $urandom_range(0, 99) < 25) begin
        phase[r] = ASKING;
        case (r % NUM_VCS)
          0: vc_mask[r] = 4'b0001;
          1: vc_mask[r] = 4'b0010;
          default: vc_mask[r] = ($urandom_range(0, 3) == 0) ? 4'b0010 : 4'b1100;
        endcase
      end
      request[r] = (phase[r] == ASKING);
      case (phase[r])
        IDLE:    abort[r] = 1'b0;
        ASKING:  abort[r] = ($urandom_range(0, 999) < 15);
        PENDING: abort[r] = ($urandom_range(0, 99) < 8);
        default: abort[r] = ($urandom_range(0, 999) < 4);
      endcase
      abort_vc[r] = '0;
      if (phase[r] == HOLDING && !abort[r]) holders.push_back(r);
    end
    for (int o = 0; o < NUM_VCS; o++) available[o] = ($urandom_range(0, 99) < 85);
    if ($urandom_range(0, 999) < 3) live = !live;
    else if (!live && $urandom_range(0, 99) < 10) live = 1'b1;
    release_valid = 1'b0;
    release_vc    = '0;
    if (holders.size() > 0 && $urandom_range(0, 99) < 45) begin
      int pick;
      pick          = holders[$urandom_range(0, holders.size()-1)];
      release_valid = 1'b1;
      release_vc    = VC_W'(held_vc[pick]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Expected choice of this cycle
  // ---------------------------------------------------------------------------

  // A VC is offered as the release of this cycle leaves it. The grant of the
  // last cycle masks it: a VC granted as free is offered only for its empty
  // slot, and a VC granted into its slot is offered only when it is released
  // now. A free VC needs a credit, and a slot goes only to a head whose class
  // names one VC.
  task automatic predict();
    bit won[REQUESTERS][NUM_VCS];
    for (int o = 0; o < NUM_VCS; o++) begin
      bit after_busy;
      bit after_next;
      bit release_now;
      release_now = release_valid && int'(release_vc) == o;
      after_busy  = release_now ? model_next[o] : model_busy[o];
      after_next  = release_now ? 1'b0 : model_next[o];
      if (pending_valid[o]) begin
        offer_free[o] = 0;
        offer_slot[o] = (pending_free[o] || release_now) && live_before;
      end else begin
        offer_free[o] = !after_busy && live_before && available[o];
        offer_slot[o] = after_busy && !after_next && live_before;
      end
    end

    // Round robin per output VC from the pointer, then the lowest VC won. No
    // requester asks while it owns or follows a VC.
    for (int r = 0; r < REQUESTERS; r++) for (int o = 0; o < NUM_VCS; o++) won[r][o] = 0;
    for (int o = 0; o < NUM_VCS; o++) begin
      winner[o] = -1;
      for (int step = 0; step < REQUESTERS; step++) begin
        int r;
        r = (pointer[o] + step) % REQUESTERS;
        if (request[r] && !abort[r] && vc_mask[r][o]
            && (offer_free[o] || (offer_slot[o] && single_class(r)))) begin
          winner[o] = r;
          break;
        end
      end
      if (winner[o] >= 0) won[winner[o]][o] = 1;
    end
    for (int r = 0; r < REQUESTERS; r++) begin
      int count;
      expect_grant[r] = 0;
      expect_vc[r]    = 0;
      count           = 0;
      for (int o = NUM_VCS - 1; o >= 0; o--) begin
        if (won[r][o]) begin
          expect_grant[r] = 1;
          expect_vc[r]    = o;
          count++;
        end
      end
      if (count > 1) double_wins++;
    end
    for (int o = 0; o < NUM_VCS; o++) begin
      taken[o] = winner[o] >= 0 && expect_vc[winner[o]] == o;
      if (winner[o] >= 0 && !taken[o]) turns_passed++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Check
  // ---------------------------------------------------------------------------

  task automatic check();
    int holder_of[REQUESTERS];
    for (int r = 0; r < REQUESTERS; r++) begin
      bit expect_eligible;
      bit expect_active;
      expect_eligible = 0;
      expect_active   = 0;
      for (int o = 0; o < NUM_VCS; o++) begin
        bit release_now;
        release_now = release_valid && int'(release_vc) == o;
        expect_eligible |= request[r] && !abort[r] && vc_mask[r][o] && offer_free[o];
        expect_active |= model_busy[o] && model_owner[o] == r;
        expect_active |= release_now && model_next[o] && model_next_owner[o] == r;
        expect_active |= pending_valid[o] && pending_owner[o] == r
            && (pending_free[o] || release_now);
      end
      if (eligible[r] !== expect_eligible)
        fail($sformatf("eligible[%0d] %b, expected %b", r, eligible[r], expect_eligible));
      if (active[r] !== expect_active)
        fail($sformatf("active[%0d] %b, expected %b", r, active[r], expect_active));
      if (grant[r] !== expect_grant[r]) begin
        fail($sformatf("grant[%0d] %b, expected %b", r, grant[r], expect_grant[r]));
      end else if (grant[r] && int'(grant_vc[r]) != expect_vc[r]) begin
        fail($sformatf("requester %0d granted VC %0d, expected VC %0d", r, grant_vc[r],
                       expect_vc[r]));
      end
    end

    // Owner state of the last update, and no requester in two places
    for (int r = 0; r < REQUESTERS; r++) holder_of[r] = 0;
    for (int o = 0; o < NUM_VCS; o++) begin
      if (busy[o] !== model_busy[o])
        fail($sformatf("VC %0d busy %b, expected %b", o, busy[o], model_busy[o]));
      if (next_valid[o] !== model_next[o])
        fail($sformatf("VC %0d next %b, expected %b", o, next_valid[o], model_next[o]));
      if (model_busy[o] && int'(owner[o]) != model_owner[o])
        fail($sformatf("VC %0d owner %0d, expected %0d", o, owner[o], model_owner[o]));
      if (model_next[o] && int'(next_owner[o]) != model_next_owner[o])
        fail($sformatf("VC %0d next owner %0d, expected %0d", o, next_owner[o],
                       model_next_owner[o]));
      if (busy[o]) holder_of[owner[o]]++;
      if (next_valid[o]) holder_of[next_owner[o]]++;
    end
    for (int r = 0; r < REQUESTERS; r++)
      if (holder_of[r] > 1) fail($sformatf("requester %0d holds %0d places", r, holder_of[r]));
  endtask

  // ---------------------------------------------------------------------------
  // Update at the clock edge
  // ---------------------------------------------------------------------------

  // An abort releases the VC of an owner or empties the slot of a next owner,
  // and wins over a release in the same cycle. A grant of the last cycle is
  // applied unless its requester aborts now.
  task automatic update();
    for (int o = 0; o < NUM_VCS; o++) begin
      bit release_now;
      bit released;
      bit next_gone;
      release_now = release_valid && int'(release_vc) == o;
      released    = release_now || (model_busy[o] && abort[model_owner[o]]);
      next_gone   = model_next[o] && abort[model_next_owner[o]];
      if (released) begin
        if (model_busy[o] && phase[model_owner[o]] == HOLDING) phase[model_owner[o]] = IDLE;
        model_busy[o] = model_next[o] && !next_gone;
        if (model_busy[o]) begin
          model_owner[o]        = model_next_owner[o];
          phase[model_owner[o]] = HOLDING;
          handoffs++;
        end
        model_next[o] = 0;
      end else if (next_gone) begin
        model_next[o] = 0;
      end

      if (pending_valid[o]) begin
        int r;
        r = pending_owner[o];
        if (abort[r]) begin
          dropped_grants++;
        end else begin
          held_vc[r] = o;
          if (model_busy[o]) begin
            model_next[o]       = 1;
            model_next_owner[o] = r;
            phase[r]            = QUEUED;
          end else begin
            model_busy[o]  = 1;
            model_owner[o] = r;
            phase[r]       = HOLDING;
          end
          if (release_now) regrant_slot++;
        end
      end

      // A VC released now and granted again now
      if (release_now && taken[o]) regrant_now++;

      pending_valid[o] = taken[o];
      pending_free[o]  = offer_free[o];
      pending_owner[o] = winner[o];
      if (taken[o]) pointer[o] = (winner[o] + 1) % REQUESTERS;
    end

    for (int r = 0; r < REQUESTERS; r++) begin
      if (abort[r]) begin
        if (phase[r] == ASKING) waiting_aborts++;
        phase[r]  = IDLE;
        waited[r] = 0;
      end else if (expect_grant[r]) begin
        phase[r]  = PENDING;
        waited[r] = 0;
        grants++;
      end else if (phase[r] == PENDING) begin
        // The grant was applied above, or dropped by an abort
      end else if (phase[r] == ASKING) begin
        waited[r]++;
        if (waited[r] > max_wait) max_wait = waited[r];
        if (waited[r] == WAIT_LIMIT) fail($sformatf("requester %0d starved", r));
      end
    end
    live_before = live;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors         = 0;
    grants         = 0;
    max_wait       = 0;
    regrant_now   = 0;
    regrant_slot   = 0;
    double_wins    = 0;
    waiting_aborts = 0;
    dropped_grants = 0;
    handoffs       = 0;
    turns_passed   = 0;
    live           = 1'b1;
    live_before    = 1'b0;
    request        = '0;
    vc_mask        = '0;
    abort          = '0;
    abort_vc       = '0;
    available      = '0;
    release_valid  = 1'b0;
    release_vc     = '0;
    for (int o = 0; o < NUM_VCS; o++) begin
      model_busy[o]    = 0;
      model_next[o]    = 0;
      model_owner[o]   = 0;
      model_next_owner[o] = 0;
      pending_valid[o] = 0;
      pending_free[o]  = 0;
      pending_owner[o] = 0;
      pointer[o]       = 0;
    end
    for (int r = 0; r < REQUESTERS; r++) begin
      phase[r]   = IDLE;
      waited[r]  = 0;
      held_vc[r] = 0;
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      drive();
      #1 predict();
      check();
      if (corrected) fail("repair reported without an upset");
      @(posedge clk);
      update();
    end

    $display(
        "FIGURE vcalloc_staged: %0d grants, %0d handoffs, %0d VCs granted in their release cycle, %0d slot grants applied in a release cycle, %0d double wins, %0d turns passed on, %0d aborts while waiting, %0d grants dropped by an abort, longest wait %0d cycles",
        grants, handoffs, regrant_now, regrant_slot, double_wins,
        turns_passed, waiting_aborts, dropped_grants, max_wait);
    if (grants < CYCLES / 4) fail("too few grants");
    if (handoffs == 0) fail("no handoff to a next owner");
    if (regrant_now == 0) fail("no VC granted in the cycle of its release");
    if (regrant_slot == 0) fail("no slot grant applied in the cycle of a release");
    if (double_wins == 0) fail("no requester won two VCs");
    if (waiting_aborts == 0) fail("no abort while a head waited");
    if (dropped_grants == 0) fail("no grant dropped by an abort");
    if (errors == 0) begin
      $display("TEST PASSED vcalloc_staged");
      $finish;
    end else begin
      $display("TEST FAILED vcalloc_staged: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
