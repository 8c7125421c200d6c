// =============================================================================
// tb_link_heartbeat.sv
// Control word spacing of the link transmitter
// =============================================================================

`timescale 1ns / 1ps

module tb_link_heartbeat;
  import hmk_pkg::*;

  localparam int PERIOD = int'(DEFAULT_HEARTBEAT_PERIOD);
  localparam int SPACING = PERIOD / 2;
  localparam int QUIET_CYCLES = 4000;
  localparam int MIXED_CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 100000;

  // ---------------------------------------------------------------------------
  // Clock, reset and transmitter
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n;
  int   cycle = 0;
  int   errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED heartbeat_gap: watchdog");
      $fatal(1);
    end
  end

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, message);
  endtask

  logic                                 flit_valid;
  logic                                 flit_coming;
  flit_t                                flit;
  logic                                 flit_ready;
  logic       [SEQ_W-1:0]               next_seq;
  logic                                 tx_valid;
  link_word_t                           tx_word;
  logic       [NUM_VCS-1:0][HELD_W-1:0] no_held;

  // Outputs the bench does not check
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 resume_error;
  logic                                 rewind_valid;
  logic       [SEQ_W-1:0]               rewind_seq;
  logic       [SEQ_W-1:0]               ack_seq;
  logic                                 replay_take;
  logic                                 write_valid;
  logic       [SEQ_W-1:0]               write_seq;
  logic                                 replay_event;
  logic                                 protocol_error;
  logic                                 vote_corrected;
  /* verilator lint_on UNUSEDSIGNAL */

  assign no_held = '0;

  // The peer acknowledges every word at once, so the window never closes
  hmk_link_tx u_tx (
      .clk             (clk),
      .rst_n           (rst_n),
      .rst_next_n      (rst_n),
      .restart         (1'b0),
      .restart_next    (1'b0),
      .link_up         (rst_n),
      .heartbeat_period(DEFAULT_HEARTBEAT_PERIOD),
      .hint_tx         ('0),
      .flit_valid      (flit_valid),
      .flit_coming     (flit_coming),
      .flit_vc         ('0),
      .flit            (flit),
      .flit_ready      (flit_ready),
      .return_valid    (1'b0),
      .return_vc       ('0),
      .buffer_held     (no_held),
      .rx_expected     ('0),
      .rx_expected_kept(1'b1),
      .nak_request     (1'b0),
      .init_request    (1'b0),
      .answer_request  (1'b0),
      .lost_state      (1'b0),
      .token           ('0),
      .echo_token      ('0),
      .peer_ack_valid  (rst_n),
      .peer_ack        (next_seq),
      .peer_nak_valid  (1'b0),
      .peer_nak_seq    ('0),
      .apply_valid     (1'b0),
      .apply_discard   (1'b0),
      .apply_peer_lost (1'b0),
      .apply_seq       ('0),
      .resume_error    (resume_error),
      .rebase_valid    (1'b0),
      .rebase_seq      ('0),
      .rewind_valid    (rewind_valid),
      .rewind_seq      (rewind_seq),
      .next_seq        (next_seq),
      .ack_seq         (ack_seq),
      .replay_valid    (1'b0),
      .replay_body     ('0),
      .replay_cancel   (1'b0),
      .replay_take     (replay_take),
      .tx_valid        (tx_valid),
      .tx_word         (tx_word),
      .write_valid     (write_valid),
      .write_seq       (write_seq),
      .replay_event    (replay_event),
      .protocol_error  (protocol_error),
      .vote_corrected  (vote_corrected)
  );

  // ---------------------------------------------------------------------------
  // Gap monitor
  // ---------------------------------------------------------------------------

  // A gap is quiet when no data word left between its two control words
  int last_control;
  bit data_in_gap;
  int gap_count;
  int quiet_count;
  int quiet_shortest;
  int quiet_longest;
  int longest;
  int at_period;
  int last_gap;
  bit last_gap_quiet;
  bit monitor_on;
  bit flit_seen;

  task automatic monitor_reset();
    last_control    = -1;
    data_in_gap     = 0;
    gap_count       = 0;
    quiet_count     = 0;
    quiet_shortest  = WATCHDOG_CYCLES;
    quiet_longest   = 0;
    longest         = 0;
    at_period       = 0;
  endtask

  // Sampled at the rising edge, so every signal shows the cycle that ends
  always @(posedge clk) begin
    if (monitor_on && tx_valid) begin
      if (tx_word.kind != KIND_CONTROL) begin
        data_in_gap = 1;
      end else begin
        if (last_control >= 0) begin
          last_gap       = cycle - last_control;
          last_gap_quiet = !data_in_gap;
          gap_count++;
          if (last_gap > longest) longest = last_gap;
          if (last_gap == SPACING) at_period++;
          if (last_gap > SPACING)
            fail($sformatf("control gap of %0d cycles, over the spacing of %0d", last_gap, SPACING));
          if (!data_in_gap) begin
            quiet_count++;
            if (last_gap < quiet_shortest) quiet_shortest = last_gap;
            if (last_gap > quiet_longest) quiet_longest = last_gap;
            if (last_gap < SPACING - 1)
              fail($sformatf("quiet control gap of %0d cycles, under %0d", last_gap, SPACING - 1));
          end
        end
        last_control = cycle;
        data_in_gap  = 0;
      end
    end
  end

  // A flit announced after a cycle without one must leave in the cycle it
  // is offered
  bit coming_before;
  bit valid_before;
  bit flit_taken;
  int flits_checked;

  always @(posedge clk) begin
    if (monitor_on && flit_valid && coming_before && !valid_before) begin
      flits_checked++;
      if (!flit_ready) fail("announced flit held back by a control word");
    end
    coming_before = flit_coming;
    valid_before  = flit_valid;
    flit_taken    = flit_valid && flit_ready;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // Drives the flit inputs for the next cycle at the falling edge
  task automatic offer(input bit coming, input bit valid);
    flit_coming = coming;
    flit_valid  = valid;
    flit.kind   = KIND_SINGLE;
    flit.data   = FLIT_W'(cycle);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      offer(0, 0);
    end
  endtask

  task automatic wait_control();
    int seen;
    seen = last_control;
    while (last_control == seen) @(negedge clk);
  endtask

  // Nothing announced: every gap is half the period less one cycle
  task automatic phase_quiet();
    monitor_reset();
    idle(QUIET_CYCLES);
    $display("FIGURE link_heartbeat_gap quiet: %0d gaps of %0d to %0d cycles (period %0d)",
             quiet_count, quiet_shortest, quiet_longest, PERIOD);
    if (quiet_count < QUIET_CYCLES / SPACING - 2)
      fail("too few control words with nothing announced");
    if (quiet_count != gap_count) fail("data words sent with nothing announced");
    if (quiet_shortest != SPACING - 1 || quiet_longest != SPACING - 1)
      fail($sformatf("quiet gaps of %0d to %0d cycles, expected exactly %0d", quiet_shortest,
                     quiet_longest, SPACING - 1));
  endtask

  // A flit announced in every cycle and never offered: every control word
  // is held once and follows the one before by exactly half the period
  task automatic phase_announced();
    monitor_reset();
    repeat (QUIET_CYCLES) begin
      @(negedge clk);
      offer(1, 0);
    end
    idle(1);
    $display("FIGURE link_heartbeat_gap announced: %0d gaps of %0d to %0d cycles (period %0d)",
             quiet_count, quiet_shortest, quiet_longest, PERIOD);
    if (quiet_count < QUIET_CYCLES / SPACING - 2)
      fail("too few control words with a flit announced");
    if (quiet_shortest != SPACING || quiet_longest != SPACING)
      fail($sformatf("announced gaps of %0d to %0d cycles, expected exactly %0d", quiet_shortest,
                     quiet_longest, SPACING));
  endtask

  // A flit announced at each offset around the cycle in which the heartbeat
  // falls due. Only the one announced in that very cycle stretches the gap.
  task automatic phase_due_sweep();
    int stretched;
    stretched = 0;
    for (int offset = -3; offset <= 3; offset++) begin
      idle(2 * PERIOD);
      wait_control();
      // The heartbeat is loaded two cycles ahead of its word on the pins, and
      // the stimulus of the cycle after that word is already in place
      idle(SPACING - 5 + offset);
      @(negedge clk);
      offer(1, 0);
      @(negedge clk);
      offer(0, 1);
      @(negedge clk);
      offer(0, 0);
      wait_control();
      if (offset == 0) begin
        if (last_gap != SPACING)
          fail($sformatf("heartbeat held for a flit followed after %0d cycles, expected %0d",
                         last_gap, SPACING));
        stretched++;
      end else if (last_gap >= SPACING) begin
        fail($sformatf("flit announced %0d cycles from the due cycle stretched the gap to %0d",
                       offset, last_gap));
      end
    end
    if (stretched != 1) fail("the due cycle was never met");
  endtask

  // Random flits, announced a cycle ahead, in bursts and alone
  task automatic phase_mixed();
    bit next_valid;
    monitor_reset();
    next_valid = 0;
    repeat (MIXED_CYCLES) begin
      @(negedge clk);
      if (flit_valid && !flit_taken) begin
        offer(1, 1);
        next_valid = 1;
      end else begin
        bit coming;
        coming = ($urandom_range(0, 99) < 4) || (next_valid && $urandom_range(0, 99) < 60);
        offer(coming, next_valid);
        next_valid = coming;
      end
    end
    while (flit_valid) begin
      @(negedge clk);
      if (flit_taken) offer(0, 0);
    end
    idle(2 * PERIOD);
    $display(
        "FIGURE link_heartbeat_gap mixed: %0d gaps, longest %0d, %0d at half the period, %0d quiet of %0d to %0d cycles, %0d announced flits checked",
        gap_count, longest, at_period, quiet_count, quiet_shortest, quiet_longest, flits_checked);
    if (flits_checked < 100) fail("too few announced flits");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n         = 1'b0;
    monitor_on    = 0;
    coming_before = 0;
    valid_before  = 0;
    flits_checked = 0;
    offer(0, 0);
    monitor_reset();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    monitor_on = 1;

    phase_quiet();
    phase_announced();
    phase_due_sweep();
    phase_mixed();

    if (errors == 0) begin
      $display("TEST PASSED heartbeat_gap");
      $finish;
    end else begin
      $display("TEST FAILED heartbeat_gap: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
