// =============================================================================
// hmk_buffer_claim_tb.sv
// Buffer claims of one input against a packet model
// =============================================================================

module hmk_buffer_claim_tb;
  import hmk_pkg::*;

  localparam int unsigned COLUMNS = 4;
  localparam int unsigned COLUMN_W = $clog2(COLUMNS);
  localparam int unsigned SLOTS = 4;
  localparam int unsigned RETURN_DELAY = 3;
  localparam int unsigned WAIT_LIMIT = 200;

  typedef enum int {
    IDLE,
    ASKING,
    REQUESTED,
    SENDING
  } phase_e;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                             clk;
  logic                             rst_n;
  logic [NUM_VCS-1:0]               asking;
  logic [NUM_VCS-1:0][COLUMN_W-1:0] asking_column;
  logic [COLUMNS-1:0][ NUM_VCS-1:0] empty;
  logic [NUM_VCS-1:0]               grant;
  logic [NUM_VCS-1:0][COLUMN_W-1:0] grant_column;
  logic [NUM_VCS-1:0]               drop;
  logic [NUM_VCS-1:0][COLUMN_W-1:0] drop_column;
  logic [NUM_VCS-1:0]               ready;
  logic                             corrected;

  hmk_buffer_claim #(
      .NUM_COLUMNS(COLUMNS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .asking       (asking),
      .asking_column(asking_column),
      .empty        (empty),
      .grant        (grant),
      .grant_column (grant_column),
      .drop         (drop),
      .drop_column  (drop_column),
      .ready        (ready),
      .corrected    (corrected)
  );

  // ---------------------------------------------------------------------------
  // Packet and buffer model
  // ---------------------------------------------------------------------------

  phase_e      phase         [NUM_VCS];
  int unsigned column        [NUM_VCS];
  int unsigned flits_left    [NUM_VCS];
  int unsigned waited        [NUM_VCS];
  int unsigned worst_wait    [NUM_VCS];
  int unsigned grants        [NUM_VCS];
  int unsigned credits       [COLUMNS] [NUM_VCS];
  int unsigned due           [COLUMNS] [NUM_VCS] [$];
  int          holder        [COLUMNS] [NUM_VCS];

  int unsigned cycle;
  int unsigned errors;
  int unsigned repair_pulses;
  int unsigned grant_percent;
  int unsigned start_percent [NUM_VCS];
  int          fixed_column  [NUM_VCS];
  string       test_name;
  int unsigned seed;

  function automatic void fail(input string message);
    errors++;
    if (errors < 12) $display("ERROR @%0d: %s", cycle, message);
  endfunction

  function automatic int unsigned buffer_of(input int unsigned vc);
    return (vc == VC_CONTROL) ? VC_CONTROL : VC_ESCAPE;
  endfunction

  // Inputs for the coming cycle, from the model state
  task automatic drive();
    for (int v = 0; v < NUM_VCS; v++) begin
      grant[v] = phase[v] == REQUESTED && $urandom_range(0, 99) < grant_percent;
      asking[v] = phase[v] == ASKING || (phase[v] == REQUESTED && !grant[v]);
      asking_column[v] = COLUMN_W'(column[v]);
      grant_column[v] = COLUMN_W'(column[v]);
      drop[v] = phase[v] == SENDING && flits_left[v] == 1 && credits[column[v]][buffer_of(v)] > 0;
      drop_column[v] = COLUMN_W'(column[v]);
    end
    for (int c = 0; c < COLUMNS; c++)
      for (int b = 0; b < NUM_VCS; b++) empty[c][b] = credits[c][b] == SLOTS;
  endtask

  // Model step at the end of the cycle, with the outputs of the unit
  task automatic advance();
    for (int v = 0; v < NUM_VCS; v++) begin
      int unsigned b;
      b = buffer_of(v);
      if (ready[v]) begin
        if (!asking[v]) fail($sformatf("VC %0d ready without asking", v));
        if (!empty[column[v]][b]) fail($sformatf("VC %0d ready with buffer %0d not empty", v, b));
        if (holder[column[v]][b] >= 0)
          fail($sformatf("VC %0d ready while VC %0d holds buffer %0d", v, holder[column[v]][b], b));
      end
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int w = v + 1; w < NUM_VCS; w++) begin
        if (ready[v] && ready[w] && column[v] == column[w] && buffer_of(v) == buffer_of(w))
          fail($sformatf("VC %0d and VC %0d ready for one buffer", v, w));
      end
    end

    // Slot returns
    for (int c = 0; c < COLUMNS; c++)
      for (int b = 0; b < NUM_VCS; b++)
        while (due[c][b].size() != 0 && due[c][b][0] <= cycle) begin
          void'(due[c][b].pop_front());
          credits[c][b]++;
        end

    for (int v = 0; v < NUM_VCS; v++) begin
      int unsigned b;
      b = buffer_of(v);
      case (phase[v])
        IDLE: begin
          if ($urandom_range(0, 99) < start_percent[v]) begin
            column[v] = (fixed_column[v] >= 0) ? fixed_column[v] : $urandom_range(0, COLUMNS - 1);
            phase[v]  = ASKING;
            waited[v] = 0;
          end
        end
        ASKING: begin
          if (ready[v]) phase[v] = REQUESTED;
        end
        REQUESTED: begin
          if (grant[v]) begin
            if (holder[column[v]][b] >= 0)
              fail($sformatf("VC %0d granted buffer %0d held by VC %0d", v, b, holder[column[v]][b]
                   ));
            holder[column[v]][b] = v;
            phase[v] = SENDING;
            flits_left[v] = $urandom_range(1, 12);
            grants[v]++;
            if (waited[v] > worst_wait[v]) worst_wait[v] = waited[v];
          end else begin
            phase[v] = ready[v] ? REQUESTED : ASKING;
          end
        end
        SENDING: begin
          if (credits[column[v]][b] > 0) begin
            credits[column[v]][b]--;
            due[column[v]][b].push_back(cycle + RETURN_DELAY);
            if (drop[v]) begin
              holder[column[v]][b] = -1;
              phase[v] = IDLE;
            end else begin
              flits_left[v]--;
            end
          end
        end
        default: ;
      endcase
      if (phase[v] == ASKING || phase[v] == REQUESTED) begin
        waited[v]++;
        if (waited[v] == WAIT_LIMIT)
          fail($sformatf(
               "VC %0d waited %0d cycles for buffer %0d of column %0d", v, WAIT_LIMIT, b, column[v]
               ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Clock and run
  // ---------------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) if (rst_n && corrected) repair_pulses++;

  // One bit of one copy of the voted claim state flipped after a falling
  // edge. The vote hides it, and exactly one repair shows at the next edge.
  task automatic flip_claims(input int unsigned flips);
    int unsigned copy_index;
    int unsigned bit_index;
    int unsigned pulses_before;
    int unsigned wrong;
    wrong = 0;
    repeat (flips) begin
      repeat ($urandom_range(2, 12)) @(posedge clk);
      @(negedge clk);
      #1;
      pulses_before = repair_pulses;
      copy_index = $urandom % 3;
      bit_index = $urandom % $bits(dut.u_state.copy_q[0]);
      dut.u_state.copy_q[copy_index][bit_index] = ~dut.u_state.copy_q[copy_index][bit_index];
      @(negedge clk);
      if (repair_pulses != pulses_before + 1) wrong++;
    end
    $display("claim_upset: %0d flips, %0d repair pulses, %0d flips without exactly one", flips,
             repair_pulses, wrong);
    if (wrong != 0 || repair_pulses != flips)
      fail($sformatf("%0d of %0d flips not seen as one repair", wrong, flips));
  endtask

  task automatic run(input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      drive();
      #2 advance();
      @(posedge clk);
      cycle++;
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "claim_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle  = 0;
    repair_pulses = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      phase[v]         = IDLE;
      column[v]        = 0;
      flits_left[v]    = 0;
      waited[v]        = 0;
      worst_wait[v]    = 0;
      grants[v]        = 0;
      start_percent[v] = 0;
      fixed_column[v]  = -1;
    end
    for (int c = 0; c < COLUMNS; c++)
    for (int b = 0; b < NUM_VCS; b++) begin
      credits[c][b] = SLOTS;
      holder[c][b]  = -1;
    end
    grant_percent = 100;
    rst_n = 1'b0;
    drive();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    case (test_name)
      // A stream of VC1 packets and two heads that fell to the escape VC,
      // all for buffer 1 of one column
      "claim_rotate": begin
        for (int v = VC_ESCAPE; v < NUM_VCS; v++) begin
          fixed_column[v]  = 2;
          start_percent[v] = (v == VC_ESCAPE) ? 100 : 5;
        end
        run(4000);
      end
      // Random heads on every VC and column, allocators that grant late
      "claim_random": begin
        grant_percent = 60;
        for (int v = 0; v < NUM_VCS; v++) start_percent[v] = $urandom_range(20, 100);
        run(20000);
      end
      // Random heads as above with copies of the claim state flipped
      "claim_upset": begin
        grant_percent = 60;
        for (int v = 0; v < NUM_VCS; v++) start_percent[v] = $urandom_range(20, 100);
        fork
          run(12000);
          flip_claims(1000);
        join
      end
      default: fail({"unknown test ", test_name});
    endcase

    if (test_name != "claim_upset" && repair_pulses != 0)
      fail($sformatf("%0d repair pulses without an upset", repair_pulses));
    for (int v = 0; v < NUM_VCS; v++) begin
      $display("%s: VC %0d, %0d claims, longest wait %0d cycles", test_name, v, grants[v],
               worst_wait[v]);
      if (start_percent[v] != 0 && grants[v] == 0) fail($sformatf("VC %0d never claimed", v));
    end
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule
