// =============================================================================
// hmk_vcalloc_tb.sv
// VC allocator against a reference ownership model
// =============================================================================

module hmk_vcalloc_tb;
  import hmk_pkg::*;

  localparam int unsigned PORT = 3;
  localparam int unsigned NUM_INPUTS = NUM_PORTS;
  localparam int unsigned REQUESTERS = NUM_INPUTS * NUM_VCS;
  localparam int unsigned REQUESTER_W = $clog2(REQUESTERS);
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WAIT_LIMIT = 2000;
  localparam int unsigned WATCHDOG = 100000;

  typedef enum int {
    IDLE,
    ASKING,
    HOLDING
  } phase_e;

  logic                                   clk;
  logic                                   rst_n;
  logic [REQUESTERS-1:0]                  request;
  logic [REQUESTERS-1:0][    NUM_VCS-1:0] vc_mask;
  logic [REQUESTERS-1:0]                  abort;
  logic [   NUM_VCS-1:0]                  available;
  logic                                   live;
  logic                                   release_valid;
  logic [      VC_W-1:0]                  release_vc;
  logic [REQUESTERS-1:0]                  eligible;
  logic [REQUESTERS-1:0]                  grant;
  logic [REQUESTERS-1:0][       VC_W-1:0] grant_vc;
  logic [   NUM_VCS-1:0]                  busy;
  logic [   NUM_VCS-1:0][REQUESTER_W-1:0] owner;

  hmk_vcalloc #(
      .PORT      (PORT),
      .NUM_INPUTS(NUM_INPUTS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .request      (request),
      .vc_mask      (vc_mask),
      .abort        (abort),
      .available    (available),
      .live         (live),
      .release_valid(release_valid),
      .release_vc   (release_vc),
      .eligible     (eligible),
      .grant        (grant),
      .grant_vc     (grant_vc),
      .busy         (busy),
      .owner        (owner)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  phase_e                    phase      [REQUESTERS];
  int                        held_vc    [REQUESTERS];
  int unsigned               waited     [REQUESTERS];
  logic        [NUM_VCS-1:0] model_busy;
  int                        model_owner[   NUM_VCS];
  int unsigned               errors;
  int unsigned               grants;
  int unsigned               max_wait;
  int unsigned               seed;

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
    end
  endtask

  // ---------------------------------------------------------------------------
  // Check
  // ---------------------------------------------------------------------------

  task automatic check();
    logic [NUM_VCS-1:0][REQUESTERS-1:0] candidate;
    logic [NUM_VCS-1:0]                 vc_granted;
    for (int o = 0; o < NUM_VCS; o++) begin
      for (int r = 0; r < REQUESTERS; r++) begin
        candidate[o][r] = request[r] && !abort[r] && vc_mask[r][o] && !model_busy[o]
            && available[o] && live;
      end
    end
    vc_granted = '0;
    for (int r = 0; r < REQUESTERS; r++) begin
      logic expect_eligible;
      expect_eligible = 1'b0;
      for (int o = 0; o < NUM_VCS; o++) expect_eligible |= candidate[o][r];
      if (eligible[r] !== expect_eligible) fail($sformatf("eligible[%0d] mismatch", r));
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
    for (int o = 0; o < NUM_VCS; o++) begin
      if (model_busy[o] && owner[o] != REQUESTER_W'(model_owner[o])) begin
        fail($sformatf("VC %0d owner %0d expected %0d", o, owner[o], model_owner[o]));
      end
    end
  endtask

  task automatic update();
    for (int r = 0; r < REQUESTERS; r++) begin
      if (abort[r] && phase[r] == HOLDING) begin
        model_busy[held_vc[r]] = 1'b0;
      end
      if (abort[r]) begin
        phase[r]  = IDLE;
        waited[r] = 0;
      end
    end
    if (release_valid) begin
      for (int r = 0; r < REQUESTERS; r++) begin
        if (phase[r] == HOLDING && held_vc[r] == int'(release_vc)) phase[r] = IDLE;
      end
      model_busy[release_vc] = 1'b0;
    end
    for (int r = 0; r < REQUESTERS; r++) begin
      if (grant[r]) begin
        phase[r]                 = HOLDING;
        held_vc[r]               = int'(grant_vc[r]);
        model_busy[grant_vc[r]]  = 1'b1;
        model_owner[grant_vc[r]] = r;
        grants++;
        waited[r] = 0;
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
    void'($urandom(seed));
    errors        = 0;
    grants        = 0;
    max_wait      = 0;
    model_busy    = '0;
    live          = 1'b1;
    request       = '0;
    vc_mask       = '0;
    abort         = '0;
    available     = '0;
    release_valid = 1'b0;
    release_vc    = '0;
    for (int r = 0; r < REQUESTERS; r++) begin
      phase[r]  = IDLE;
      waited[r] = 0;
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      drive();
      #1 check();
      @(posedge clk);
      update();
    end
    $display("vcalloc: %0d grants, longest wait %0d cycles", grants, max_wait);
    if (grants < CYCLES / 4) fail("too few grants");
    if (errors == 0) begin
      $display("TEST PASSED vcalloc_random");
      $finish;
    end else begin
      $display("TEST FAILED vcalloc_random: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
