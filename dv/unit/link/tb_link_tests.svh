// =============================================================================
// tb_link_tests.svh
// Directed and random link tests
// =============================================================================

// ---------------------------------------------------------------------------
// Shorthands
// ---------------------------------------------------------------------------

// Flipping payload bit 0 fails every check of the word
localparam logic [LINK_W-1:0] FLIP_PAYLOAD = LINK_W'(1);

task automatic restart_side(int s, int length);
  state_lost(s);
  restart_next[s] = 1;
  wait_cycles(length);
  restart_next[s] = 0;
endtask

task automatic wait_fault(int s, int count, int limit, string what);
  int waited = 0;
  while (
  `PICK(s, u_serializer.applied)
  < count) begin
    @(negedge clk);
    if (++waited > limit) begin
      fail($sformatf("%s never happened", what));
      return;
    end
  end
endtask

task automatic wait_retrain(int s, int previous, int limit);
  int waited = 0;
  while (event_count[s][3] <= previous) begin
    @(negedge clk);
    if (++waited > limit) begin
      fail($sformatf("side %0d never retrained", s));
      return;
    end
  end
endtask

function automatic int buffered_total(int s);
  int total = 0;
  for (int v = 0; v < NUM_VCS; v++) total += `PICK(s, u_sink.queue[v].size());
  return total;
endfunction

// ---------------------------------------------------------------------------
// Normal operation
// ---------------------------------------------------------------------------

// A REPLAY is sent only in answer to a NAK
task automatic expect_no_replay(int cycles);
  ctrl_msg_t message;
  repeat (cycles) begin
    @(negedge clk);
    for (int s = 0; s < SIDES; s++) begin
      message = ctrl_msg_t'(tx_word[s].payload);
      if (tx_valid[s] && tx_word[s].kind == KIND_CONTROL && message.ctype == CTRL_REPLAY)
        fail($sformatf("side %0d sent a REPLAY on an error-free link", s));
    end
  end
endtask

// An idle link whose source announces a flit in every cycle and never sends
// one. Every ACK and heartbeat is held once, and the gap between control
// words must still stay within half the heartbeat period. Packets cross
// both ways first, because the periodic word of a side that is still
// answering is an INIT_ACK, and an INIT_ACK is never held.
task automatic test_heartbeat_hold();
  int unsigned last_control[SIDES];
  int unsigned longest[SIDES];
  int unsigned cycle_count;
  int unsigned held;
  wait_up();
  traffic(1, 60);
  wait_cycles(100);
  drain_and_check();
  `SET(0, u_source.coming_percent, 100)
  cycle_count = 0;
  held = 0;
  for (int s = 0; s < SIDES; s++) begin
    last_control[s] = 0;
    longest[s] = 0;
  end
  repeat (5000) begin
    @(negedge clk);
    cycle_count++;
    held += `PICK(0, u_link.u_tx.state_q.ack_held);
    for (int s = 0; s < SIDES; s++) begin
      if (tx_valid[s] && tx_word[s].kind == KIND_CONTROL) begin
        if (last_control[s] != 0 && cycle_count - last_control[s] > longest[s])
          longest[s] = cycle_count - last_control[s];
        last_control[s] = cycle_count;
      end
    end
  end
  `SET(0, u_source.coming_percent, 0)
  $display("FIGURE link_heartbeat_hold longest control gap %0d cycles with every ACK held, %0d without, %0d holds (period %0d)",
           longest[0], longest[1], held, DEFAULT_HEARTBEAT_PERIOD);
  if (held == 0) fail("no control word was held for a coming flit");
  for (int s = 0; s < SIDES; s++) begin
    if (longest[s] > DEFAULT_HEARTBEAT_PERIOD / 2)
      fail($sformatf("side %0d control gap %0d over half the heartbeat period", s, longest[s]));
  end
  drain_and_check();
endtask

// Control words of both sides over an idle window. Every gap must be half
// the heartbeat period less one cycle. While answering, INIT_ACK must keep
// coming within the half period.
task automatic check_idle_gaps(string phase, bit answering, int cycles);
  localparam int unsigned SPACING = DEFAULT_HEARTBEAT_PERIOD / 2;
  ctrl_msg_t   message;
  int unsigned now;
  int unsigned last_control[SIDES];
  int unsigned last_answer [SIDES];
  int unsigned words       [SIDES];
  int unsigned answers     [SIDES];
  int unsigned odd         [SIDES];

  now = 0;
  for (int s = 0; s < SIDES; s++) begin
    last_control[s] = 0;
    last_answer[s] = 0;
    words[s] = 0;
    answers[s] = 0;
    odd[s] = 0;
  end

  repeat (cycles) begin
    @(negedge clk);
    now++;
    for (int s = 0; s < SIDES; s++) begin
      if (!tx_valid[s]) continue;
      if (tx_word[s].kind != KIND_CONTROL) begin
        fail($sformatf("%s: side %0d sent a data word on an idle link", phase, s));
        continue;
      end
      message = ctrl_msg_t'(tx_word[s].payload);
      words[s]++;
      if (last_control[s] != 0 && now - last_control[s] != SPACING - 1) begin
        odd[s]++;
        if (odd[s] <= 4)
          fail($sformatf("%s: side %0d control gap of %0d cycles, expected %0d", phase, s,
                         now - last_control[s], SPACING - 1));
      end
      last_control[s] = now;
      if (message.ctype == CTRL_INIT_ACK) begin
        if (!answering) fail($sformatf("%s: side %0d sent an INIT_ACK while up", phase, s));
        if (last_answer[s] != 0 && now - last_answer[s] > SPACING)
          fail($sformatf("%s: side %0d INIT_ACK gap of %0d cycles, over %0d", phase, s,
                         now - last_answer[s], SPACING));
        last_answer[s] = now;
        answers[s]++;
      end
    end
  end

  for (int s = 0; s < SIDES; s++) begin
    $display("FIGURE link_answer_gap %s side %0d: %0d control words, %0d INIT_ACK, %0d gaps not %0d cycles",
             phase, s, words[s], answers[s], odd[s], SPACING - 1);
    if (words[s] < cycles / SPACING - 1)
      fail($sformatf("%s: side %0d sent only %0d control words", phase, s, words[s]));
    if (answering && answers[s] < cycles / SPACING - 1)
      fail($sformatf("%s: side %0d sent only %0d INIT_ACK while answering", phase, s, answers[s]));
    if (`PICK(s, u_link.u_train.state_q.peer_accepted) == answering)
      fail($sformatf("bench: %s: side %0d answering %0d at the end", phase, s, !answering));
  end
endtask

// Idle link after bring-up, first with both sides answering, then after one
// exchange of packets with only heartbeats
task automatic test_answer_gap();
  localparam int unsigned WINDOW = 40 * DEFAULT_HEARTBEAT_PERIOD;
  wait_up();
  wait_cycles(DEFAULT_HEARTBEAT_PERIOD);
  check_idle_gaps("answering", 1, WINDOW);

  traffic(1, 60);
  wait_cycles(100);
  drain_and_check();
  check_idle_gaps("up", 0, WINDOW);
  drain_and_check();
endtask

task automatic test_basic();
  wait_up();
  traffic(1, 60);
  expect_no_replay(5000);
  for (int s = 0; s < SIDES; s++) begin
    if (hint_rx[s] !== hint_tx[1-s]) begin
      fail($sformatf("side %0d hint_rx %0d, peer sends %0d", s, hint_rx[s], hint_tx[1-s]));
    end
  end
  drain_and_check();
endtask

// Flits delivered per cycle over a window, one or both directions loaded
task automatic measure_efficiency(int latency, bit both_ways);
  longint start[SIDES];
  longint stalls[SIDES];
  if (latency == 0) latency = `PICK(0, u_serializer.latency);
  for (int s = 0; s < SIDES; s++) `SET(s, u_serializer.latency, latency)
  wait_up();
  for (int s = 0; s < SIDES; s++) begin
    `SET(s, u_source.min_length, 8)
    `SET(s, u_source.max_length, 32)
  end
  `SET(0, u_source.enable, 1)
  `SET(0, u_source.rate_percent, 100)
  if (both_ways) begin
    `SET(1, u_source.enable, 1)
    `SET(1, u_source.rate_percent, 100)
  end
  wait_cycles(2000);
  for (int s = 0; s < SIDES; s++) begin
    start[s]  = delivered_total[s];
    stalls[s] = window_stalls[s];
  end
  wait_cycles(20000);
  for (int s = 0; s < (both_ways ? SIDES : 1); s++) begin
    $display(
        "FIGURE link_efficiency side %0d to %0d: %0.1f %% of cycles carry a flit, %0d cycles with the window closed, peer ACKs every %0d words (serializer latency %0d, %s, 8-32 flit packets)",
        s, 1 - s, 100.0 * real'(delivered_total[s] - start[s]) / 20000.0,
        window_stalls[s] - stalls[s], `PICK(1 - s, u_link.u_tx.state_q.ack_batch), latency,
        both_ways ? "both directions saturated" : "one direction saturated");
    if (window_stalls[s] != stalls[s] && latency <= LATENCY_FULL_RATE)
      fail($sformatf("side %0d window closed at serializer latency %0d", s, latency));
  end
  drain_and_check();
endtask

// Replay round trip, from a corrupted word leaving the transmitter pins to
// its resend leaving them, against REPLAY_ROUND_TRIP
task automatic test_replay_rtt(int latency);
  longint round_trip;
  for (int s = 0; s < SIDES; s++) `SET(s, u_serializer.latency, latency)
  wait_up();
  traffic(1, 50);
  wait_cycles(500);
  ser_fault(0, MATCH_DATA, 0, ACTION_FLIP, FLIP_PAYLOAD);
  wait_fault(0, 1, 1000, "data word corruption");
  while (`PICK(0, u_serializer.resend_cycle) < 0 && cycle < max_cycles - 1000) @(negedge clk);
  round_trip = `PICK(0, u_serializer.resend_cycle) - `PICK(0, u_serializer.last_fault_cycle);
  $display(
      "FIGURE replay_round_trip %0d cycles from corrupted word to its resend at the transmitter pins (serializer latency %0d cycles each way, limit %0d)",
      round_trip, latency, replay_round_trip(latency));
  if (round_trip > replay_round_trip(latency))
    fail($sformatf("replay round trip %0d cycles at serializer latency %0d, limit %0d", round_trip,
                   latency, replay_round_trip(latency)));
  expect_detected(1, "corrupted word");
  drain_and_check();
endtask

// ---------------------------------------------------------------------------
// Single faults
// ---------------------------------------------------------------------------

task automatic test_crc_credit();
  wait_up();
  traffic(1, 70);
  wait_cycles(400);
  ser_fault(0, MATCH_DATA_CREDIT, 20, ACTION_FLIP, FLIP_PAYLOAD);
  ser_fault(1, MATCH_DATA_CREDIT, 40, ACTION_FLIP, LINK_W'(1) << 66);
  wait_fault(0, 1, 5000, "corruption of a word with a credit");
  wait_fault(1, 1, 5000, "corruption of a credit bit");
  wait_cycles(2000);
  expect_detected(0, "credit word");
  expect_detected(1, "credit word");
  drain_and_check();
endtask

task automatic test_nak_lost();
  wait_up();
  traffic(1, 50);
  wait_cycles(400);
  ser_fault(1, MATCH_NAK, 0, ACTION_DROP);
  ser_fault(0, MATCH_DATA, 10, ACTION_FLIP, FLIP_PAYLOAD);
  wait_fault(0, 1, 2000, "data word corruption");
  wait_fault(1, 1, 2000, "NAK loss");
  wait_cycles(3000);
  expect_detected(1, "corrupted word");
  drain_and_check();
endtask

task automatic test_ack_lost();
  wait_up();
  traffic(1, 50);
  wait_cycles(400);
  for (int k = 0; k < 6; k++) begin
    ser_fault(1, MATCH_ACK, k, ACTION_DROP);
  end
  wait_fault(1, 6, 5000, "ACK loss");
  wait_cycles(2000);
  drain_and_check();
endtask

task automatic test_both_lose();
  wait_up();
  traffic(1, 100);
  wait_cycles(600);
  for (int s = 0; s < SIDES; s++) begin
    ser_fault(s, MATCH_DATA, 0, ACTION_FLIP, FLIP_PAYLOAD);
  end
  wait_fault(0, 1, 100, "corruption A to B");
  wait_fault(1, 1, 100, "corruption B to A");
  wait_cycles(3000);
  for (int s = 0; s < SIDES; s++) begin
    expect_detected(s, "crossed corruption");
    if (event_count[s][2] != 0) fail($sformatf("side %0d declared the link dead", s));
  end
  drain_and_check();
endtask

// Word 63 corrupted, word 64 carries the CRC pattern that passes against 63
task automatic test_alias();
  wait_up();
  traffic(1, 100);
  ser_fault(0, MATCH_DATA_SEQ, 0, ACTION_ALIAS_NEXT, '0, 8'd63);
  wait_fault(0, 2, 5000, "alias pair on words 63 and 64");
  wait_cycles(2000);
  expect_detected(1, "word 63");
  drain_and_check();
endtask

// Last word before an idle link is lost: found by the next control word
task automatic test_lost_last_word();
  longint fault_cycle;
  longint delay;
  longint previous;
  wait_up();
  wait_cycles(300);
  ser_fault(0, MATCH_DATA, 0, ACTION_DROP);
  previous = delivered_total[0];
  `SET(0, u_source.budget, 1)
  `SET(0, u_source.enable, 1)
  wait_fault(0, 1, 200, "loss of the last word");
  fault_cycle = `PICK(0, u_serializer.last_fault_cycle);
  while (delivered_total[0] == previous && cycle < max_cycles - 1000) @(negedge clk);
  delay = cycle - fault_cycle;
  $display("FIGURE lost_last_word_delay %0d cycles from loss to delivery (serializer latency %0d)",
           delay, `PICK(0, u_serializer.latency));
  if (delay > 4 * `PICK(0, u_serializer.latency) + 40) begin
    fail($sformatf(
         "lost last word delivered after %0d cycles, more than one replay round trip", delay));
  end
  `SET(0, u_source.budget, -1)
  drain_and_check();
endtask

// ---------------------------------------------------------------------------
// Link drop shorter than the death time
// ---------------------------------------------------------------------------

// Cut of 100 cycles, well inside the three heartbeats a cut may lose
localparam int SHORT_CUT = 100;
localparam int LONG_CUT = 400;
localparam int THREE_BEAT_CUT = 3 * 64;

task automatic cut_and_restore(int first, int second, int gap, int length);
  `SET(first, u_serializer.cut, 1)
  wait_cycles(gap);
  if (second >= 0) `SET(second, u_serializer.cut, 1)
  wait_cycles(length);
  `SET(first, u_serializer.cut, 0)
  if (second >= 0) `SET(second, u_serializer.cut, 0)
endtask

// Both sides must have kept their state and resumed by retry
task automatic expect_resumed(int replaying_side);
  for (int s = 0; s < SIDES; s++) begin
    if (event_count[s][2] != 0) fail($sformatf("side %0d declared a short drop dead", s));
    if (event_count[s][3] != 0) fail($sformatf("side %0d retrained after a short drop", s));
    if (event_count[s][4] != 0) fail($sformatf("side %0d truncated after a short drop", s));
  end
  for (int s = 0; s < SIDES; s++) begin
    if ((replaying_side < 0 || replaying_side == s) && event_count[s][1] == 0)
      fail($sformatf("side %0d lost words in the drop but never replayed", s));
  end
endtask

// Words in flight A to B and B to A lost
task automatic test_drop_word_lost();
  wait_up();
  forbid_load = 1;
  traffic(1, 80);
  wait_cycles(700);
  cut_and_restore(0, 1, 0, SHORT_CUT);
  wait_cycles(1000);
  drain_and_check();
  expect_resumed(-1);
endtask

// Words delivered but their ACKs lost, then the other direction drops too
task automatic test_drop_ack_lost();
  wait_up();
  forbid_load = 1;
  traffic(1, 80);
  wait_cycles(700);
  cut_and_restore(1, 0, 30, SHORT_CUT - 30);
  wait_cycles(1000);
  drain_and_check();
  expect_resumed(-1);
endtask

// One direction cut
task automatic test_drop_one_way();
  wait_up();
  forbid_load = 1;
  traffic(1, 80);
  wait_cycles(700);
  cut_and_restore(0, -1, 0, SHORT_CUT);
  wait_cycles(1000);
  drain_and_check();
  expect_resumed(0);
endtask

// Both windows fill in the cut, so only heartbeats cross the link, and the
// cut loses three of them in a row. The fourth arrives four periods after
// the last one seen and fails its context check, yet no side dies.
task automatic test_drop_three_beats();
  wait_up();
  forbid_load = 1;
  traffic(1, 100);
  wait_cycles(700);
  for (int phase = 0; phase < 4; phase++) begin
    cut_and_restore(0, 1, 0, cut_losing(THREE_BEAT_CUT));
    wait_cycles(600 + 16 * phase);
  end
  drain_and_check();
  expect_resumed(-1);
endtask

// Drop under traffic while the peer buffer holds at least 150 flits
task automatic test_retrain_held();
  wait_up();
  forbid_load = 1;
  `SET(1, u_sink.stall, '1)
  `SET(0, u_source.budget, 150)
  `SET(0, u_source.enable, 1)
  wait_cycles(1500);
  if (buffered_total(1) != 150)
    fail($sformatf("peer buffer holds %0d, expected 150", buffered_total(1)));
  `SET(0, u_source.budget, -1)
  traffic(1, 80);
  wait_cycles(60);
  cut_and_restore(0, 1, 0, SHORT_CUT);
  wait_cycles(500);
  `SET(1, u_sink.stall, '0)
  wait_cycles(2000);
  drain_and_check();
  expect_resumed(-1);
endtask

// ---------------------------------------------------------------------------
// Link drop longer than the death time
// ---------------------------------------------------------------------------

// Largest unknown level seen on each side
int unknown_peak[SIDES] = '{0, 0};

always @(negedge clk) begin
  for (int s = 0; s < SIDES; s++) if (int'(unknown[s]) > unknown_peak[s]) unknown_peak[s] = unknown[s];
end

// The dead side holds its replay window as unknown and retrains with
// lost_state set, so the peer discards its own window too. Each side counts
// the packets whose head the other did not receive, and both mirrors restart
// from the INIT counts.
task automatic long_drop(int first, int second, bit second_dies);
  wait_up();
  track_retrain = 1;
  traffic(1, 80);
  wait_cycles(700);
  cut_and_restore(first, second, 0, LONG_CUT);
  wait_up(6000);
  wait_cycles(1000);
  drain_and_check();
  if (retrain_open) fail("retrain never completed with both mirrors reloaded");
  if (event_count[1-first][2] == 0)
    fail($sformatf("side %0d never declared the link dead", 1 - first));
  if (second_dies && event_count[first][2] == 0)
    fail($sformatf("side %0d never declared the link dead", first));
  if (!second_dies && event_count[first][2] != 0)
    fail($sformatf("side %0d declared the link dead although it kept receiving", first));
  for (int s = 0; s < SIDES; s++) begin
    if (event_count[s][3] == 0) fail($sformatf("side %0d never retrained", s));
    // Only a side whose own direction was cut loses whole packets
    if ((s == first || s == second) && event_count[s][4] == 0)
      fail($sformatf("side %0d counted no truncated packet", s));
    if (reload_checks[s] == 0) fail($sformatf("side %0d never restarted its mirror", s));
    if (unknown[s] != 0)
      fail($sformatf("side %0d still holds %0d unknown packets after the retrain", s, unknown[s]));
    check_truncation(s);
  end
  for (int s = 0; s < SIDES; s++) begin
    if (event_count[s][2] != 0 && unknown_peak[s] < event_count[s][4])
      fail($sformatf("side %0d held %0d unknown packets while dead and counted %0d truncated",
                     s, unknown_peak[s], event_count[s][4]));
  end
endtask

// ---------------------------------------------------------------------------
// Counting rule at a death
// ---------------------------------------------------------------------------

// Flit numbers and sequence numbers of side 0 agree while side 0 sends only
// flits, which holds while side 1 sends none, so side 0 has no credit to
// return. Packets are four flits on VC0.
localparam int SPLIT_PACKET = 25;

task automatic send_packets(int packets);
  `SET(0, u_source.budget, 4 * packets)
  `SET(0, u_source.enable, 1)
  while (`PICK(0, u_source.budget) != 0) @(negedge clk);
  `SET(0, u_source.enable, 0)
endtask

task automatic quiet_source_setup();
  `SET(0, u_source.vc_enable, 4'b0001)
  `SET(0, u_source.min_length, 4)
  `SET(0, u_source.max_length, 4)
  `SET(0, u_source.rate_percent, 100)
endtask

// Packet P is words 100 to 103, both directions are cut once word 101 has
// reached side 1. Side 1 expects 102, holds P open and closes it. Side 0
// holds P as unknown while dead and does not count it after the retrain.
task automatic test_death_split();
  int unsigned cut_cycle;
  wait_up();
  track_retrain = 1;
  quiet_source_setup();
  send_packets(SPLIT_PACKET);
  wait_cycles(500);
  fork
    send_packets(1);
    begin
      do @(negedge clk);
      while (!(rx_valid[1] && rx_word[1].kind == KIND_BODY
               && tag_number(rx_word[1].payload) == 4 * SPLIT_PACKET + 1));
      `SET(0, u_serializer.cut, 1)
      `SET(1, u_serializer.cut, 1)
      cut_cycle = cycle;
    end
  join
  while (!(events[0].link_death || `PICK(0, u_link.link_dead))) @(negedge clk);
  wait_cycles(300);
  if (unknown[0] != 1)
    fail($sformatf("side 0 holds %0d unknown packets while dead, expected 1", unknown[0]));
  if (rx_expected[1] != 8'(4 * SPLIT_PACKET + 2))
    fail($sformatf("side 1 reads expected number %0d while dead, expected %0d", rx_expected[1],
                   4 * SPLIT_PACKET + 2));
  `SET(0, u_serializer.cut, 0)
  `SET(1, u_serializer.cut, 0)
  wait_up(6000);
  wait_cycles(200);
  if (unknown[0] != 0) fail($sformatf("side 0 holds %0d unknown packets after the retrain",
                                      unknown[0]));
  if (event_count[0][4] != 0)
    fail($sformatf("side 0 counted %0d truncated packets, packet P is closed by side 1",
                   event_count[0][4]));
  if (packet_delivered[0][SPLIT_PACKET] != 2)
    fail($sformatf("packet P delivered %0d flits before the cut, expected 2",
                   packet_delivered[0][SPLIT_PACKET]));
  $display("FIGURE death_split cut at cycle %0d, unknown 1, truncated %0d", cut_cycle,
           event_count[0][4]);
  traffic(1, 60);
  wait_cycles(2000);
  drain_and_check();
  check_truncation(0);
  check_truncation(1);
endtask

// Both directions are cut, then side 0 sends packet C, which it ends itself
// with an error end mark after two flits, and a whole packet Q. Both lie at
// or after side 1's expected number. C was counted where it was cut, so side
// 0 holds and counts Q only.
int unsigned dead_unknown;

task automatic send_cut_then_whole();
  quiet_source_setup();
  send_packets(SPLIT_PACKET);
  wait_cycles(500);
  `SET(0, u_serializer.cut, 1)
  `SET(1, u_serializer.cut, 1)
  `SET(0, u_source.cut_after, 2)
  `SET(0, u_source.budget, 3)
  `SET(0, u_source.enable, 1)
  while (`PICK(0, u_source.budget) != 0) @(negedge clk);
  `SET(0, u_source.enable, 0)
  `SET(0, u_source.cut_after, 0)
  send_packets(1);
  while (!(events[0].link_death || `PICK(0, u_link.link_dead))) @(negedge clk);
  wait_cycles(300);
  dead_unknown = unknown[0];
  if (unknown[0] != 1)
    fail($sformatf("side 0 holds %0d unknown packets while dead, expected 1", unknown[0]));
  if (rx_expected[1] != 8'(4 * SPLIT_PACKET))
    fail($sformatf("side 1 reads expected number %0d while dead, expected %0d", rx_expected[1],
                   4 * SPLIT_PACKET));
endtask

task automatic test_death_cut();
  wait_up();
  track_retrain = 1;
  send_cut_then_whole();
  `SET(0, u_serializer.cut, 0)
  `SET(1, u_serializer.cut, 0)
  wait_up(6000);
  wait_cycles(200);
  if (unknown[0] != 0) fail($sformatf("side 0 holds %0d unknown packets after the retrain",
                                      unknown[0]));
  if (event_count[0][4] != 1)
    fail($sformatf("side 0 counted %0d truncated packets, expected 1 (Q)", event_count[0][4]));
  $display("FIGURE death_cut unknown %0d while dead, truncated %0d", dead_unknown,
           event_count[0][4]);
  traffic(1, 60);
  wait_cycles(2000);
  drain_and_check();
  check_truncation(0);
  check_truncation(1);
endtask

// The link stays cut, and the bench writes side 1's expected number into
// side 0, as management does with LINK_REPLAY_UNKNOWN. With the number known
// Q counts as truncated, and without it as unresolved. A write while the link
// is up changes nothing, and the bring-up after the cut finds the window
// empty.
task automatic resolve_write_to(int s, bit known, logic [SEQ_W-1:0] expected,
                                int quoted = -1);
  resolve_known[s] = known;
  resolve_expected[s] = expected;
  resolve_generation[s] = (quoted < 0) ? generation[s] : WINDOW_GEN_W'(quoted);
  resolve_write[s] = 1;
  @(negedge clk);
  resolve_write[s] = 0;
endtask

task automatic test_death_resolve(bit known);
  wait_up();
  track_retrain = 1;
  resolve_write_to(0, 1, 8'd0);
  wait_cycles(200);
  if (!link_up[0] || event_count[0][4] != 0 || event_count[0][8] != 0)
    fail("a resolve write while the link is up had an effect");
  send_cut_then_whole();
  wait_cycles(2000);
  if (unknown[0] != 1 || event_count[0][4] != 0 || event_count[0][8] != 0)
    fail($sformatf("side 0 resolved its window without a write: unknown %0d", unknown[0]));
  resolve_write_to(0, known, rx_expected[1]);
  wait_cycles(300);
  if (unknown[0] != 0)
    fail($sformatf("side 0 holds %0d unknown packets after the write", unknown[0]));
  if (event_count[0][4] != (known ? 1 : 0) || event_count[0][8] != (known ? 0 : 1))
    fail($sformatf("side 0 counted %0d truncated and %0d unresolved after the write",
                   event_count[0][4], event_count[0][8]));
  $display("FIGURE death_resolve known %0d, truncated %0d, unresolved %0d", known,
           event_count[0][4], event_count[0][8]);
  `SET(0, u_serializer.cut, 0)
  `SET(1, u_serializer.cut, 0)
  wait_up(6000);
  wait_cycles(200);
  if (event_count[0][4] + event_count[0][8] != 1)
    fail($sformatf("side 0 counted the window again at the bring-up: %0d truncated, %0d unresolved",
                   event_count[0][4], event_count[0][8]));
  traffic(1, 60);
  wait_cycles(2000);
  drain_and_check();
  check_truncation(0, known);
  check_truncation(1);
endtask

// Side 0 dies with one packet in its window, comes back up, carries ten
// packets and dies again with two. A write of the number and generation read
// after the first death is ignored, and a write of the current ones resolves
// the window. Neither write moves the expected number of side 0.
task automatic cut_and_die(int packets);
  `SET(0, u_serializer.cut, 1)
  `SET(1, u_serializer.cut, 1)
  send_packets(packets);
  while (!(events[0].link_death || `PICK(0, u_link.link_dead))) @(negedge clk);
  wait_cycles(300);
  if (unknown[0] != packets)
    fail($sformatf("side 0 holds %0d unknown packets while dead, expected %0d", unknown[0],
                   packets));
endtask

task automatic test_death_resolve_stale();
  logic [WINDOW_GEN_W-1:0] old_generation;
  logic [SEQ_W-1:0]        old_expected;
  logic [SEQ_W-1:0]        own_expected;
  int                      truncated_before;
  wait_up();
  track_retrain = 1;
  quiet_source_setup();
  send_packets(SPLIT_PACKET);
  wait_cycles(500);
  cut_and_die(1);
  old_generation = generation[0];
  old_expected   = rx_expected[1];
  if (!rx_kept[1]) fail("side 1 reads kept 0 while side 0 is dead");
  `SET(0, u_serializer.cut, 0)
  `SET(1, u_serializer.cut, 0)
  wait_up(6000);
  send_packets(10);
  wait_cycles(500);
  cut_and_die(2);
  if (generation[0] == old_generation)
    fail($sformatf("side 0 generation still %0d after the second death", old_generation));
  truncated_before = event_count[0][4];
  own_expected     = rx_expected[0];

  resolve_write_to(0, 1, old_expected, old_generation);
  wait_cycles(300);
  if (unknown[0] != 2 || event_count[0][4] != truncated_before || event_count[0][8] != 0)
    fail($sformatf("a stale write had an effect: unknown %0d, truncated %0d, unresolved %0d",
                   unknown[0], event_count[0][4] - truncated_before, event_count[0][8]));

  resolve_write_to(0, 1, rx_expected[1]);
  wait_cycles(300);
  if (unknown[0] != 0 || event_count[0][4] != truncated_before + 2 || event_count[0][8] != 0)
    fail($sformatf("the current write left unknown %0d, truncated %0d, unresolved %0d",
                   unknown[0], event_count[0][4] - truncated_before, event_count[0][8]));
  if (rx_expected[0] != own_expected)
    fail($sformatf("the writes moved the expected number of side 0 from %0d to %0d",
                   own_expected, rx_expected[0]));
  $display("FIGURE death_resolve_stale generation %0d then %0d, truncated %0d by the current write",
           old_generation, generation[0], event_count[0][4] - truncated_before);

  `SET(0, u_serializer.cut, 0)
  `SET(1, u_serializer.cut, 0)
  wait_up(6000);
  traffic(1, 60);
  wait_cycles(2000);
  drain_and_check();
  check_truncation(0);
  check_truncation(1);
endtask

// A full replay window on both sides, both directions cut, and the cut
// ends as the first side declares the link dead. The peer INIT then arrives
// while the death walk of 128 words still runs.
task automatic test_death_quick_init();
  bit init_in_walk = 0;
  wait_up();
  track_retrain = 1;
  traffic(1, 100);
  wait_cycles(700);
  `SET(0, u_serializer.cut, 1)
  `SET(1, u_serializer.cut, 1)
  while (!(events[0].link_death || events[1].link_death)) @(negedge clk);
  `SET(0, u_serializer.cut, 0)
  `SET(1, u_serializer.cut, 0)
  fork
    begin
      repeat (400) begin
        @(negedge clk);
        for (int s = 0; s < SIDES; s++)
          if (`PICK(s, u_link.discard_mode) && !`PICK(s, u_link.resolve_mode)
              && `PICK(s, u_link.peer_init_valid))
            init_in_walk = 1;
      end
    end
    wait_up(6000);
  join
  if (!init_in_walk) fail("no peer INIT arrived during a death walk");
  wait_cycles(1000);
  drain_and_check();
  for (int s = 0; s < SIDES; s++) check_truncation(s);
endtask

// Side 1 is core reset while side 0 has ten packets unacknowledged. Side 1
// comes back with kept clear, so side 0 counts them unresolved.
task automatic test_peer_core_reset();
  wait_up();
  quiet_source_setup();
  send_packets(4);
  wait_cycles(300);
  `SET(1, u_serializer.cut, 1)
  send_packets(10);
  wait_cycles(20);
  state_lost(0);
  state_lost(1);
  rst_next_n[1] = 0;
  wait_cycles(20);
  `SET(1, u_serializer.cut, 0)
  rst_next_n[1] = 1;
  wait_up(6000);
  wait_cycles(200);
  if (event_count[0][8] != 10)
    fail($sformatf("side 0 counted %0d unresolved packets, expected 10", event_count[0][8]));
  if (event_count[0][4] != 0)
    fail($sformatf("side 0 counted %0d truncated packets after a core reset of its peer",
                   event_count[0][4]));
  if (event_count[0][2] != 0) fail("side 0 declared the link dead");
  for (int s = 0; s < SIDES; s++)
    if (unknown[s] != 0) fail($sformatf("side %0d holds unknown packets without a death", s));
  traffic(1, 60);
  wait_cycles(2000);
  drain_and_check();
endtask

// ---------------------------------------------------------------------------
// Lost state
// ---------------------------------------------------------------------------

// Core reset leaves token 0 and each entry into training adds one
task automatic expect_token(int s, logic [VC_W-1:0] token);
  init_msg_t message;
  int sent = 0;
  while (!link_up[s]) begin
    @(negedge clk);
    message = init_msg_t'(tx_word[s].payload);
    if (tx_valid[s] && tx_word[s].kind == KIND_CONTROL
        && message.ctype inside {CTRL_INIT, CTRL_INIT_ACK}) begin
      sent++;
      if (tx_word[s].vc != token)
        fail($sformatf("side %0d trains with token %0d, expected %0d", s, tx_word[s].vc, token));
    end
  end
  if (sent == 0) fail($sformatf("side %0d came up without sending INIT", s));
endtask

// Port restart while the peer buffer holds 150 flits
task automatic test_restart_held();
  wait_up();
  `SET(1, u_sink.stall, '1)
  `SET(0, u_source.budget, 150)
  `SET(0, u_source.enable, 1)
  `SET(1, u_source.enable, 1)
  wait_cycles(1500);
  restart_side(0, 40);
  fork
    expect_token(0, VC_W'(1));
    wait_up(6000);
  join
  `SET(0, u_source.budget, -1)
  traffic(1, 100);
  wait_cycles(3000);
  `SET(1, u_sink.stall, '0)
  wait_cycles(2000);
  drain_and_check();
endtask

// Full peer buffer, then restart: the mirror must start from 512 held
task automatic test_restart_full();
  wait_up();
  `SET(1, u_sink.stall, '1)
  traffic(1, 100);
  wait_cycles(3000);
  restart_side(0, 40);
  wait_up(6000);
  wait_cycles(2000);
  `SET(1, u_sink.stall, '0)
  wait_cycles(2000);
  drain_and_check();
endtask

// The peer drains a full buffer through a port restart, so the word it forms
// in its last cycle up carries a credit and reaches the pins as it loads
task automatic test_restart_draining();
  int credited_loads;
  wait_up();
  `SET(1, u_sink.stall, '1)
  `SET(0, u_source.enable, 1)
  wait_cycles(1500);
  `SET(0, u_source.enable, 0)
  wait_cycles(100);
  `SET(1, u_sink.stall, '0)
  restart_side(0, 40);

  credited_loads = 0;
  for (int n = 0; n < 400; n++) begin
    @(negedge clk);
    if (mirror_load[1] && tx_valid[1] && tx_word[1].kind != KIND_CONTROL && tx_word[1].credit_valid)
      credited_loads++;
  end
  if (credited_loads == 0)
    fail("side 1 sent no credit in the cycle of its count load");
  $display("FIGURE restart_draining %0d count loads of side 1 met a credit on its pins",
           credited_loads);

  wait_up(6000);
  wait_cycles(1000);
  drain_and_check();
endtask

// Peer restarts while this side still expects sequence 0: traffic runs
// one way only, so side 0 never accepts a sequenced word from side 1
task automatic test_restart_seq0();
  int previous;
  wait_up();
  `SET(0, u_source.enable, 1)
  wait_cycles(600);
  previous = event_count[0][3];
  restart_side(1, 20);
  wait_retrain(0, previous, 3000);
  wait_up(6000);
  traffic(1, 60);
  wait_cycles(3000);
  drain_and_check();
endtask

// The final INIT acknowledgement of bring-up is lost in both directions
task automatic test_init_ack_lost();
  for (int s = 0; s < SIDES; s++) begin
    ser_fault(s, MATCH_INIT_ACK, 0, ACTION_DROP);
    ser_fault(s, MATCH_INIT_ACK, 1, ACTION_DROP);
  end
  wait_up(6000);
  traffic(1, 60);
  wait_cycles(3000);
  drain_and_check();
endtask

// A restart right after bring-up meets INIT_ACKs still in flight
task automatic test_stale_ack();
  for (int s = 0; s < SIDES; s++) `SET(s, u_serializer.latency, 40)
  while (!ctrl[1].link_up) @(negedge clk);
  traffic(1, 100);
  wait_cycles(3);
  restart_side(1, 2);
  wait_up(8000);
  wait_cycles(3000);
  drain_and_check();
endtask

// Restarted side comes up, then the link drops before the peer is up: the
// peer must still learn that this side lost its state
task automatic test_restart_then_drop();
  for (int s = 0; s < SIDES; s++) `SET(s, u_serializer.latency, 40)
  wait_up();
  traffic(1, 80);
  wait_cycles(600);
  restart_side(1, 20);
  while (!ctrl[1].link_up) @(negedge clk);
  cut_and_restore(0, 1, 0, 400);
  wait_up(8000);
  wait_cycles(3000);
  drain_and_check();
endtask

// Core reset of one side alone in mid-traffic, offer in its first cycle
task automatic test_core_reset();
  wait_up();
  traffic(1, 80);
  wait_cycles(1500);
  state_lost(0);
  state_lost(1);
  `SET(0, u_source.offer_in_reset, 1)
  rst_next_n[0] = 0;
  wait_cycles(20);
  rst_next_n[0] = 1;
  @(negedge clk);
  `SET(0, u_source.offer_in_reset, 0)
  wait_up(6000);
  wait_cycles(3000);
  drain_and_check();
endtask

// Core reset right after bring-up, then a port restart, on a slow link:
// the token sequence of the side repeats while old answers are in flight
task automatic test_core_reset_restart();
  for (int s = 0; s < SIDES; s++) `SET(s, u_serializer.latency, 40)
  wait_up();
  traffic(1, 80);
  wait_cycles(10);
  state_lost(0);
  state_lost(1);
  rst_next_n[0] = 0;
  wait_cycles(4);
  rst_next_n[0] = 1;
  restart_side(0, 2);
  wait_up(8000);
  wait_cycles(3000);
  drain_and_check();
endtask

// Side 0 is core reset while side 1 has heard nothing from it since the
// link came up, so its new INIT equals the one the link came up on. Side 1
// must retrain on it. Were it ignored, side 0 would go up on side 1's
// answers and take side 1's unacknowledged words a second time.
task automatic test_core_reset_unseen();
  wait_up();
  `SET(0, u_serializer.cut, 1)
  `SET(1, u_source.vc_enable, 4'b0001)
  `SET(1, u_source.min_length, 4)
  `SET(1, u_source.max_length, 4)
  `SET(1, u_source.budget, 8)
  `SET(1, u_source.enable, 1)
  while (delivered[1][VC_CONTROL] < 8) @(negedge clk);
  state_lost(0);
  state_lost(1);
  rst_next_n[0] = 0;
  wait_cycles(20);
  rst_next_n[0] = 1;
  `SET(0, u_serializer.cut, 0)
  wait_up(6000);
  wait_cycles(1000);
  if (event_count[1][3] == 0) fail("side 1 never retrained after the core reset of side 0");
  traffic(1, 60);
  wait_cycles(2000);
  drain_and_check();
endtask

// ---------------------------------------------------------------------------
// Upsets in voted state
// ---------------------------------------------------------------------------

`define LINK_FLIP_COPY(path) \
  begin \
    int unsigned copy_index; \
    int unsigned bit_index; \
    copy_index = $urandom % 3; \
    bit_index = $urandom % $bits(path.copy_q[0]); \
    path.copy_q[copy_index][bit_index] = ~path.copy_q[copy_index][bit_index]; \
  end

// One bit of one copy of a voted register flipped every 20 to 40 cycles on
// side 0 under traffic in both directions. Each flip must be repaired and
// reported once, and nothing may be lost or repeated.
task automatic test_upset_voted();
  int flips = 0;
  int reported = 0;
  wait_up();
  forbid_load = 1;
  traffic(1, 80);
  wait_cycles(500);
  fork
    begin
      repeat (400) begin
        @(negedge clk);
        case ($urandom % 8)
          0: `LINK_FLIP_COPY(g_side[0].u_link.u_rx.u_state)
          1: `LINK_FLIP_COPY(g_side[0].u_link.u_rx.u_result)
          2: `LINK_FLIP_COPY(g_side[0].u_link.u_tx.u_state)
          3: `LINK_FLIP_COPY(g_side[0].u_link.u_tx.u_held)
          4: `LINK_FLIP_COPY(g_side[0].u_link.u_train.u_state)
          5: `LINK_FLIP_COPY(g_side[0].u_link.u_replay.u_state)
          6: `LINK_FLIP_COPY(g_side[0].u_link.u_replay.u_fix)
          default: `LINK_FLIP_COPY(g_side[0].u_link.u_replay.u_events)
        endcase
        flips++;
        wait_cycles(20 + $urandom % 20);
      end
    end
    begin
      forever begin
        @(posedge clk);
        if (repaired[0]) reported++;
      end
    end
  join_any
  wait_cycles(10);
  disable fork;
  $display("FIGURE upset_voted %0d copy flips on side 0, %0d repairs reported", flips, reported);
  if (reported != flips)
    fail($sformatf("side 0 reported %0d repairs for %0d flips", reported, flips));
  if (repaired[1]) fail("side 1 reported a repair");
  drain_and_check();
  expect_resumed(SIDES);
endtask

// ---------------------------------------------------------------------------
// Random runs
// ---------------------------------------------------------------------------

task automatic random_run(real bit_error_rate, real drop_rate, int length);
  longint injected = 0;
  wait_up();
  for (int s = 0; s < SIDES; s++) begin
    `SET(s, u_serializer.bit_error_rate, bit_error_rate)
    `SET(s, u_serializer.drop_rate, drop_rate)
    `SET(s, u_sink.drain_percent, 90)
  end
  traffic(1, 80);
  wait_cycles(length);
  for (int s = 0; s < SIDES; s++) injected += `PICK(s, u_serializer.random_errors);
  $display("FIGURE random_errors %0d bit errors injected in %0d cycles at rate %g", injected,
           length, bit_error_rate);
  drain_and_check();
endtask

// ---------------------------------------------------------------------------
// Dispatch
// ---------------------------------------------------------------------------

task automatic run_test(string name);
  case (name)
    "basic":              test_basic();
    "heartbeat_hold":     test_heartbeat_hold();
    "answer_gap":         test_answer_gap();
    "efficiency":         measure_efficiency(4, 1);
    "efficiency_20":      measure_efficiency(20, 1);
    "efficiency_40":      measure_efficiency(40, 1);
    "efficiency_one_way_40": measure_efficiency(40, 0);
    "efficiency_sweep":   measure_efficiency(0, 0);
    "replay_rtt":         test_replay_rtt(4);
    "replay_rtt_20":      test_replay_rtt(20);
    "replay_rtt_40":      test_replay_rtt(40);
    "crc_credit":         test_crc_credit();
    "nak_lost":           test_nak_lost();
    "ack_lost":           test_ack_lost();
    "both_lose":          test_both_lose();
    "alias":              test_alias();
    "lost_last_word":     test_lost_last_word();
    "drop_word_lost":     test_drop_word_lost();
    "drop_three_beats":   test_drop_three_beats();
    "drop_two_periods":   test_drop_sweep(2, 1);
    "drop_two_periods_idle": test_drop_sweep(2, 0);
    "drop_three_periods": test_drop_sweep(3, 1);
    "drop_three_periods_idle": test_drop_sweep(3, 0);
    "drop_ack_lost":      test_drop_ack_lost();
    "drop_one_way":       test_drop_one_way();
    "retrain_held":       test_retrain_held();
    "death_drop":         long_drop(0, 1, 1);
    "death_one_way":      long_drop(0, -1, 0);
    "death_split":        test_death_split();
    "death_quick_init":   test_death_quick_init();
    "death_cut":          test_death_cut();
    "death_resolve":      test_death_resolve(1);
    "death_resolve_unknown": test_death_resolve(0);
    "peer_core_reset":    test_peer_core_reset();
    "upset_voted":        test_upset_voted();
    "restart_held":       test_restart_held();
    "restart_full":       test_restart_full();
    "restart_seq0":       test_restart_seq0();
    "restart_draining":   test_restart_draining();
    "init_ack_lost":      test_init_ack_lost();
    "death_resolve_stale": test_death_resolve_stale();
    "death_gap":          test_death_gap();
    "drop_three_periods_restart": test_drop_three_periods_restart();
    "drop_three_periods_answer_lost": test_drop_three_periods_answer_lost();
    "stale_ack":          test_stale_ack();
    "restart_then_drop":  test_restart_then_drop();
    "core_reset":         test_core_reset();
    "core_reset_restart": test_core_reset_restart();
    "core_reset_unseen":  test_core_reset_unseen();
    "random_ber6":        random_run(1.0e-6, 0.0, 100000);
    "random_ber6_long": begin
      for (int s = 0; s < SIDES; s++) `SET(s, u_serializer.latency, 12)
      random_run(1.0e-6, 0.0, 100000);
    end
    "random_ber4":        random_run(1.0e-4, 0.0, 40000);
    "random_drop":        random_run(2.0e-5, 1.0e-4, 40000);
    default:              fail($sformatf("unknown test %s", name));
  endcase
endtask
