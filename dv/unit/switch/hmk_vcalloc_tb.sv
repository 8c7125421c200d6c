// =============================================================================
// hmk_vcalloc_tb.sv
// VC allocator against a reference ownership model
// =============================================================================

module hmk_vcalloc_tb #(
    parameter int unsigned NUM_INPUTS  = hmk_pkg::NUM_PORTS,
    parameter bit          ABORT_BY_VC = 1'b0
);
  import hmk_pkg::*;

  localparam int unsigned PORT = 3;
  localparam int unsigned REQUESTERS = NUM_INPUTS * NUM_VCS;
  localparam int unsigned REQUESTER_W = $clog2(REQUESTERS);
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WAIT_LIMIT = 2000;
  localparam int unsigned WATCHDOG = 100000;

  typedef enum int {
    IDLE,
    ASKING,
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

  // The allocator sees the live bit of the previous cycle, and none in the
  // first cycle after reset
  logic                                   live_seen;

  hmk_vcalloc #(
      .PORT       (PORT),
      .NUM_INPUTS (NUM_INPUTS),
      .ABORT_BY_VC(ABORT_BY_VC)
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
  // Reference model
  // ---------------------------------------------------------------------------

  phase_e                    phase           [REQUESTERS];
  int                        held_vc         [REQUESTERS];
  int unsigned               waited          [REQUESTERS];
  logic        [NUM_VCS-1:0] model_busy;
  int                        model_owner     [   NUM_VCS];
  logic        [NUM_VCS-1:0] model_next;
  int                        model_next_owner[   NUM_VCS];
  int unsigned               handoffs;
  int unsigned               release_grants;
  int unsigned               release_aborts;
  int unsigned               release_abort_percent;
  int unsigned               errors;
  int unsigned               grants;
  int unsigned               max_wait;
  int unsigned               seed;
  int unsigned               upset_percent;
  int unsigned               upsets;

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
    $display("TEST FAILED vcalloc_random: watchdog");
    $fatal(1);
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  task automatic drive();
    int holders[$];
    for (int r = 0; r < REQUESTERS; r++) begin
      if (phase[r] == IDLE && $urandom_range(0, 99) < 20) begin
        phase[r] = ASKING;
        case (r % NUM_VCS)
          0: vc_mask[r] = 4'b0001;
          1: vc_mask[r] = 4'b0010;
          default: vc_mask[r] = ($urandom_range(0, 3) == 0) ? 4'b0010 : 4'b1100;
        endcase
      end
      request[r] = (phase[r] == ASKING);
      abort[r]   = (phase[r] != IDLE) && ($urandom_range(0, 999) < 5);
      abort_vc[r] = VC_W'(held_vc[r]);
      if (phase[r] == HOLDING && !abort[r]) holders.push_back(r);
    end
    for (int o = 0; o < NUM_VCS; o++) available[o] = ($urandom_range(0, 99) < 85);
    if ($urandom_range(0, 999) < 3) live = !live;
    else if (!live && $urandom_range(0, 99) < 10) live = 1'b1;
    release_valid = 1'b0;
    release_vc    = '0;
    if (holders.size() > 0 && $urandom_range(0, 99) < 40) begin
      int pick;
      pick          = holders[$urandom_range(0, holders.size()-1)];
      release_valid = 1'b1;
      release_vc    = VC_W'(held_vc[pick]);
      if (model_next[held_vc[pick]] && $urandom_range(0, 99) < release_abort_percent)
        abort[model_next_owner[held_vc[pick]]] = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Check
  // ---------------------------------------------------------------------------

  // A free VC with a credit goes to any requester of its class. A busy VC
  // with an empty next-owner slot goes only to a requester of VC0 or VC1.
  task automatic check();
    logic [NUM_VCS-1:0][REQUESTERS-1:0] candidate;
    logic [NUM_VCS-1:0][REQUESTERS-1:0] free_candidate;
    logic [NUM_VCS-1:0]                 vc_granted;
    for (int o = 0; o < NUM_VCS; o++) begin
      for (int r = 0; r < REQUESTERS; r++) begin
        bit single;
        single = (vc_mask[r] == 4'b0001) || (vc_mask[r] == 4'b0010);
        free_candidate[o][r] = request[r] && !abort[r] && vc_mask[r][o] && !model_busy[o]
            && available[o] && live_seen;
        candidate[o][r] = free_candidate[o][r]
            || (request[r] && !abort[r] && vc_mask[r][o] && model_busy[o] && !model_next[o]
                && single && live_seen);
      end
    end
    vc_granted = '0;
    for (int r = 0; r < REQUESTERS; r++) begin
      logic expect_eligible;
      logic expect_active;
      expect_eligible = 1'b0;
      expect_active   = 1'b0;
      for (int o = 0; o < NUM_VCS; o++) begin
        expect_eligible |= free_candidate[o][r];
        expect_active |= model_busy[o] && model_owner[o] == r;
      end
      if (eligible[r] !== expect_eligible) fail($sformatf("eligible[%0d] mismatch", r));
      if (active[r] !== expect_active) fail($sformatf("active[%0d] mismatch", r));
      if (grant[r]) begin
        if (!candidate[grant_vc[r]][r]) begin
          fail($sformatf("requester %0d granted VC %0d it cannot take", r, grant_vc[r]));
        end
        if (vc_granted[grant_vc[r]]) fail($sformatf("VC %0d granted twice", grant_vc[r]));
        vc_granted[grant_vc[r]] = 1'b1;
      end
    end
    for (int o = 0; o < 3; o++) begin
      if (|candidate[o] && !vc_granted[o]) fail($sformatf("VC %0d left idle with requests", o));
    end
    if (|candidate[3] && !vc_granted[3] && !vc_granted[2]) fail("VC 3 left idle with requests");
    if (busy !== model_busy) fail($sformatf("busy %b expected %b", busy, model_busy));
    if (next_valid !== model_next) fail($sformatf("next %b expected %b", next_valid, model_next));
    for (int o = 0; o < NUM_VCS; o++) begin
      if (model_busy[o] && owner[o] != REQUESTER_W'(model_owner[o])) begin
        fail($sformatf("VC %0d owner %0d expected %0d", o, owner[o], model_owner[o]));
      end
      if (model_next[o] && next_owner[o] != REQUESTER_W'(model_next_owner[o])) begin
        fail($sformatf("VC %0d next owner %0d expected %0d", o, next_owner[o], model_next_owner[o]
             ));
      end
    end
  endtask

  task automatic update();
    logic [NUM_VCS-1:0] released;
    released = '0;
    for (int o = 0; o < NUM_VCS; o++) begin
      if (model_busy[o] && abort[model_owner[o]]) released[o] = 1'b1;
      if (release_valid && int'(release_vc) == o) released[o] = 1'b1;
    end
    for (int r = 0; r < REQUESTERS; r++) begin
      if (grant[r] && released[grant_vc[r]] && model_busy[grant_vc[r]]
          && !model_next[grant_vc[r]]) begin
        release_grants++;
      end
    end
    for (int o = 0; o < NUM_VCS; o++) begin
      bit next_gone;
      next_gone = model_next[o] && abort[model_next_owner[o]];
      if (released[o] && next_gone) release_aborts++;
      if (released[o]) begin
        if (model_busy[o] && phase[model_owner[o]] == HOLDING) phase[model_owner[o]] = IDLE;
        model_busy[o] = model_next[o] && !next_gone;
        if (model_busy[o]) begin
          model_owner[o] = model_next_owner[o];
          phase[model_owner[o]] = HOLDING;
          handoffs++;
        end
        model_next[o] = 1'b0;
      end else if (next_gone) begin
        model_next[o] = 1'b0;
      end
    end
    for (int r = 0; r < REQUESTERS; r++) begin
      if (abort[r]) begin
        phase[r]  = IDLE;
        waited[r] = 0;
      end
    end
    for (int r = 0; r < REQUESTERS; r++) begin
      if (grant[r]) begin
        int o;
        o          = int'(grant_vc[r]);
        held_vc[r] = o;
        grants++;
        waited[r] = 0;
        if (model_busy[o]) begin
          phase[r]            = QUEUED;
          model_next[o]       = 1'b1;
          model_next_owner[o] = r;
        end else begin
          phase[r]       = HOLDING;
          model_busy[o]  = 1'b1;
          model_owner[o] = r;
        end
      end else if (phase[r] == ASKING) begin
        waited[r]++;
        if (waited[r] > max_wait) max_wait = waited[r];
        if (waited[r] == WAIT_LIMIT) fail($sformatf("requester %0d starved", r));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("release_abort=%d", release_abort_percent)) release_abort_percent = 0;
    if (!$value$plusargs("upset=%d", upset_percent)) upset_percent = 0;
    upsets = 0;
    void'($urandom(seed));
    errors         = 0;
    grants         = 0;
    max_wait       = 0;
    model_busy     = '0;
    model_next     = '0;
    handoffs       = 0;
    release_grants = 0;
    release_aborts = 0;
    live           = 1'b1;
    request        = '0;
    vc_mask        = '0;
    abort          = '0;
    abort_vc       = '0;
    available      = '0;
    release_valid  = 1'b0;
    release_vc     = '0;
    for (int r = 0; r < REQUESTERS; r++) begin
      phase[r]   = IDLE;
      waited[r]  = 0;
      held_vc[r] = 0;
    end
    rst_n = 1'b0;
    live_seen = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      drive();
      #1 check();
      if (corrected) fail("repair reported without an upset");

      // One bit of one copy of the owner state or the grantable masks flipped
      // after the check. The vote hides it and the repair shows at once.
      if ($urandom_range(0, 99) < upset_percent) begin
        int unsigned copy_index;
        int unsigned bit_index;
        copy_index = $urandom % 3;
        #1;
        if ($urandom_range(0, 1) == 0) begin
          bit_index = $urandom % $bits(dut.u_state.copy_q[0]);
          dut.u_state.copy_q[copy_index][bit_index] ^= 1'b1;
        end else begin
          bit_index = $urandom % $bits(dut.u_grantable.copy_q[0]);
          dut.u_grantable.copy_q[copy_index][bit_index] ^= 1'b1;
        end
        #1;
        if (!corrected) fail("flipped copy not reported as repaired");
        upsets++;
      end
      @(posedge clk);
      update();
      live_seen = live;
    end
    $display("vcalloc: %0d grants, %0d handoffs to a next owner, longest wait %0d cycles", grants,
             handoffs, max_wait);
    if (grants < CYCLES / 4) fail("too few grants");
    if (upset_percent != 0) begin
      $display("vcalloc: %0d copies flipped", upsets);
      if (upsets < CYCLES * upset_percent / 200) fail("too few copies flipped");
    end
    if (handoffs == 0) fail("no handoff to a next owner seen");
    // A slot granted in the cycle its VC is released must own the VC at once
    if (release_grants == 0) fail("no slot grant in a release cycle seen");
    $display("vcalloc: %0d slot grants in a release cycle", release_grants);
    // The next owner aborted in the release cycle of its owner is not promoted
    $display("vcalloc: %0d releases with the next owner aborted", release_aborts);
    if (release_abort_percent != 0 && release_aborts < 20)
      fail("fewer than 20 releases with the next owner aborted");
    if (errors == 0) begin
      $display("TEST PASSED vcalloc_random");
      $finish;
    end else begin
      $display("TEST FAILED vcalloc_random: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
