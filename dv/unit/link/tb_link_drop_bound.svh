// =============================================================================
// tb_link_drop_bound.svh
// Link drops of two and three heartbeat periods
// =============================================================================

// Longest run of cycles in which a side received no control word, over the
// whole sweep and since the last cut began
int silence_last[SIDES] = '{-1, -1};
int silence_peak[SIDES] = '{0, 0};
int silence_cut[SIDES] = '{0, 0};
bit silence_on = 0;

always @(posedge clk) begin
  if (silence_on) begin
    for (int s = 0; s < SIDES; s++) begin
      if (rx_valid[s] && rx_word[s].kind == KIND_CONTROL) begin
        if (silence_last[s] >= 0) begin
          if (int'(cycle) - silence_last[s] > silence_peak[s])
            silence_peak[s] = int'(cycle) - silence_last[s];
          if (int'(cycle) - silence_last[s] > silence_cut[s])
            silence_cut[s] = int'(cycle) - silence_last[s];
        end
        silence_last[s] = int'(cycle);
      end
    end
  end
end

// A cut also empties the serializer line, so a receiver loses latency - 1
// cycles of words more than the cut lasts. This gives the cut that loses
// the given number of cycles at the receiver with the longer line.
function automatic int cut_losing(int lost);
  int longest;
  longest = int'(g_side[0].u_serializer.latency);
  if (int'(g_side[1].u_serializer.latency) > longest) longest = int'(g_side[1].u_serializer.latency);
  return lost - longest + 1;
endfunction

// Cuts that lose a number of periods of words, at every offset from 0 to one
// period after a control word of the side whose words are cut, first in both
// directions and then in each direction alone. No side may die, retrain or
// restart its mirror, nothing may be lost or repeated, and no receiver may go
// longer than the lost cycles plus one period less one cycle without a
// control word.
task automatic test_drop_sweep(int periods, bit loaded);
  localparam int PERIOD = int'(DEFAULT_HEARTBEAT_PERIOD);
  localparam int OFFSETS = PERIOD + 1;
  string pattern_name[3] = '{"both directions", "side 0 to side 1", "side 1 to side 0"};
  string length_name;
  string load_name;
  int    cut;
  int    bound[SIDES];
  int    deaths;
  length_name = (periods == 2) ? "two" : "three";
  load_name = loaded ? "loaded" : "idle";
  cut = cut_losing(periods * PERIOD);
  for (int s = 0; s < SIDES; s++)
    bound[s] = cut + int'(`PICK(1 - s, u_serializer.latency)) - 1 + PERIOD - 1;
  wait_up();
  forbid_load = 1;
  if (loaded) traffic(1, 80);
  wait_cycles(700);
  silence_on = 1;
  for (int pattern = 0; pattern < 3; pattern++) begin
    int first;
    int second;
    first  = (pattern == 2) ? 1 : 0;
    second = (pattern == 0) ? 1 : -1;
    for (int step = 0; step < OFFSETS; step++) begin
      do @(negedge clk); while (!(tx_valid[first] && tx_word[first].kind == KIND_CONTROL));
      wait_cycles(step);
      deaths = event_count[0][2] + event_count[1][2];
      silence_cut[0] = 0;
      silence_cut[1] = 0;
      cut_and_restore(first, second, 0, cut);
      wait_cycles(400);
      for (int s = 0; s < SIDES; s++) begin
        if (silence_cut[s] > bound[s])
          fail($sformatf("side %0d silent for %0d cycles, cut %s at offset %0d, bound %0d", s,
                         silence_cut[s], pattern_name[pattern], step, bound[s]));
      end
      if (event_count[0][2] + event_count[1][2] != deaths)
        fail($sformatf("link died, cut %s at offset %0d", pattern_name[pattern], step));
    end
  end
  silence_on = 0;
  $display(
      "FIGURE link_drop_%s_periods %s: longest silence %0d and %0d cycles after %0d cuts of %0d cycles, bound %0d and %0d, death after %0d",
      length_name, load_name, silence_peak[0], silence_peak[1],
      3 * OFFSETS, cut, bound[0], bound[1], 4 * PERIOD);
  for (int s = 0; s < SIDES; s++)
    if (silence_peak[s] < cut) fail($sformatf("side %0d never saw the cut", s));
  if (!loaded) begin
    traffic(1, 60);
    wait_cycles(2000);
  end
  drain_and_check();
  expect_resumed(loaded ? -1 : SIDES);
endtask

// ---------------------------------------------------------------------------
// Drops against a training peer
// ---------------------------------------------------------------------------

// Side 0 stays up while side 1 to side 0 is cut for three periods. The bound
// is the one of a drop between two sides that are up, and side 0 must never
// declare the link dead. A retrain is expected, because the peer restarted.
task automatic check_training_cut(string what, int step, int bound, int deaths);
  if (silence_cut[0] > bound)
    fail($sformatf("side 0 silent for %0d cycles, %s at offset %0d, bound %0d", silence_cut[0],
                   what, step, bound));
  if (event_count[0][2] != deaths)
    fail($sformatf("side 0 declared the link dead, %s at offset %0d", what, step));
endtask

// Side 1 restarts its port inside the cut, so all it sends before the cut
// ends are INITs. The link is idle, and the cut starts just before the next
// heartbeat of side 1, which gives the longest silence before it. The restart
// is moved through one period of the cut.
task automatic test_drop_three_periods_restart();
  localparam int PERIOD = int'(DEFAULT_HEARTBEAT_PERIOD);
  int cut;
  int bound;
  int deaths;
  cut   = cut_losing(3 * PERIOD);
  bound = cut + int'(g_side[1].u_serializer.latency) - 1 + PERIOD - 1;
  wait_up();
  traffic(1, 40);
  wait_cycles(700);
  traffic(0);
  wait_cycles(300);
  silence_on = 1;
  for (int step = 0; step <= PERIOD; step++) begin
    do @(negedge clk); while (!(tx_valid[1] && tx_word[1].kind == KIND_CONTROL));
    wait_cycles(PERIOD / 2 - 4);
    silence_cut[0] = 0;
    `SET(1, u_serializer.cut, 1)
    deaths = event_count[0][2];
    wait_cycles(step + 1);
    restart_side(1, 8);
    wait_cycles(cut - step - 9);
    `SET(1, u_serializer.cut, 0)
    wait_up(6000);
    wait_cycles(300);
    check_training_cut("restart in the cut", step, bound, deaths);
  end
  silence_on = 0;
  $display(
      "FIGURE link_drop_three_periods_restart: longest silence at side 0 %0d cycles after %0d cuts of %0d cycles, bound %0d, death after %0d",
      silence_peak[0], PERIOD + 1, cut, bound, 4 * PERIOD);
  traffic(1, 60);
  wait_cycles(2000);
  drain_and_check();
endtask

// Side 0 restarts and goes up on the INIT_ACK of side 1, but its own first
// two INIT_ACKs are lost, so side 1 may still train when the cut starts. The
// cut is of side 1 to side 0 alone and then of both directions, which keeps
// side 1 training to its end. It starts at every offset up to one period
// after side 0 goes up, and at least a quarter of the cuts must find side 1
// training.
task automatic test_drop_three_periods_answer_lost();
  localparam int PERIOD = int'(DEFAULT_HEARTBEAT_PERIOD);
  string pattern_name[2] = '{"side 1 to side 0", "both directions"};
  int    cut;
  int    bound;
  int    lost;
  int    deaths;
  int    training[2];
  cut   = cut_losing(3 * PERIOD);
  bound = cut + int'(g_side[1].u_serializer.latency) - 1 + PERIOD - 1;
  wait_up();
  traffic(1, 40);
  wait_cycles(700);
  silence_on = 1;
  for (int pattern = 0; pattern < 2; pattern++) begin
    training[pattern] = 0;
    for (int step = 0; step <= PERIOD; step++) begin
      lost   = int'(g_side[0].u_serializer.applied);
      deaths = event_count[0][2];
      ser_fault(0, MATCH_INIT_ACK, 0, ACTION_DROP);
      ser_fault(0, MATCH_INIT_ACK, 0, ACTION_DROP);
      restart_side(0, 8);
      while (!link_up[0]) @(negedge clk);
      silence_cut[0] = 0;
      wait_cycles(step);
      if (!link_up[1]) training[pattern]++;
      cut_and_restore(1, pattern == 1 ? 0 : -1, 0, cut);
      wait_up(6000);
      if (int'(g_side[0].u_serializer.applied) != lost + 2)
        fail($sformatf("the INIT_ACKs of side 0 were not dropped at offset %0d", step));
      wait_cycles(300);
      check_training_cut({"INIT_ACK lost before a cut of ", pattern_name[pattern]}, step, bound,
                         deaths);
    end
  end
  silence_on = 0;
  $display(
      "FIGURE link_drop_three_periods_answer_lost: longest silence at side 0 %0d cycles after %0d cuts of %0d cycles, %0d and %0d with side 1 training, bound %0d, death after %0d",
      silence_peak[0], 2 * (PERIOD + 1), cut, training[0], training[1], bound, 4 * PERIOD);
  for (int pattern = 0; pattern < 2; pattern++)
    if (4 * training[pattern] < PERIOD + 1)
      fail($sformatf("side 1 trained at the start of only %0d cuts of %s", training[pattern],
                     pattern_name[pattern]));
  drain_and_check();
endtask
