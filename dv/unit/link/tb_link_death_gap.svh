// =============================================================================
// tb_link_death_gap.svh
// Death time against the gap between control words
// =============================================================================

localparam int DEATH_SILENCE = 4 * int'(DEFAULT_HEARTBEAT_PERIOD);
localparam int DEATH_REPORT = DEATH_SILENCE + 2;
localparam int DEATH_GAPS[6] = '{248, 255, 256, 257, 258, 264};

// Good control words at the pins of side 0, and deaths of side 0
longint gap_control_cycle = -1;
longint gap_previous_cycle = -1;
longint gap_death_cycle = -1;

always @(posedge clk) begin
  ctrl_msg_t message;
  message = rx_word[0].payload;
  if (rx_valid[0] && rx_word[0].kind == KIND_CONTROL
      && message.ctype inside {CTRL_ACK, CTRL_NAK, CTRL_REPLAY, CTRL_INIT, CTRL_INIT_ACK}) begin
    gap_previous_cycle = gap_control_cycle;
    gap_control_cycle  = cycle;
  end
  if (rst_n[0] && events[0].link_death) gap_death_cycle = cycle;
end

// The link is idle, so the context of side 1 stays put and a copy of its
// last control word is still a good control word later. After a control
// word reaches side 0, every word of side 1 is withheld from the pins, and
// the copy is shown on them exactly gap cycles after the original.
task automatic test_death_gap();
  link_word_t held;
  longint     last;
  int         deaths;
  int         retrains;
  string      outcome;

  wait_up();
  track_retrain = 1;
  wait_cycles(500);
  outcome = "";

  foreach (DEATH_GAPS[i]) begin
    int gap;
    bit fatal;
    bit died;
    gap      = DEATH_GAPS[i];
    fatal    = (gap > DEATH_SILENCE);
    deaths   = event_count[0][2];
    retrains = event_count[0][3];

    // Control word, then silence, then its copy
    do @(negedge clk); while (!(rx_valid[0] && rx_word[0].kind == KIND_CONTROL));
    last = cycle;
    held = rx_word[0];
    @(negedge clk);
    g_side[1].u_serializer.hold = 1;
    while (cycle < last + gap) @(negedge clk);
    g_side[1].u_serializer.inject_word = held;
    g_side[1].u_serializer.inject = 1;
    @(negedge clk);
    g_side[1].u_serializer.inject = 0;
    g_side[1].u_serializer.hold   = 0;
    if (gap_previous_cycle != last || gap_control_cycle != last + gap)
      fail($sformatf(
           "gap %0d: control words at the pins at cycles %0d and %0d, expected %0d and %0d",
           gap,
           gap_previous_cycle,
           gap_control_cycle,
           last,
           last + gap
           ));

    // Verdict
    while (cycle < last + DEATH_REPORT + 40) @(negedge clk);
    died = (event_count[0][2] != deaths);
    if (died) outcome = {outcome, $sformatf(" %0d dead at %0d,", gap, gap_death_cycle - last)};
    else outcome = {outcome, $sformatf(" %0d up,", gap)};
    if (fatal) begin
      if (event_count[0][2] != deaths + 1)
        fail($sformatf(
             "gap %0d (%0d silent cycles): %0d deaths, expected 1",
             gap,
             gap - 1,
             event_count[0][2] - deaths
             ));
      else if (gap_death_cycle != last + DEATH_REPORT)
        fail($sformatf(
             "gap %0d: death reported %0d cycles after the last control word, expected %0d",
             gap,
             gap_death_cycle - last,
             DEATH_REPORT
             ));
    end else begin
      if (died) fail($sformatf("gap %0d (%0d silent cycles) killed the link", gap, gap - 1));
      if (event_count[0][3] != retrains || !link_up[0])
        fail($sformatf("gap %0d (%0d silent cycles) retrained the link", gap, gap - 1));
    end
    if (died || !link_up[0]) begin
      wait_up(6000);
      wait_cycles(500);
    end else begin
      wait_cycles(200);
    end
  end

  $display("FIGURE link_death_gap gaps between good control words:%s death limit %0d silent cycles",
           outcome, DEATH_SILENCE);
  if (retrain_open) fail("retrain never completed with both mirrors reloaded");
  if (event_count[1][2] != 0)
    fail($sformatf(
         "side 1 declared %0d deaths, although it heard side 0 throughout", event_count[1][2]));
  traffic(1, 60);
  wait_cycles(2000);
  drain_and_check();
endtask
