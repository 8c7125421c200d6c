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

// Cuts of a number of periods at every offset from 0 to one period after a
// control word of the side whose words are cut, first in both directions and
// then in each direction alone. The cut also empties the serializer line, so
// a receiver loses latency - 1 cycles of words more than the cut lasts. No
// side may die, retrain or restart its mirror, nothing may be lost or
// repeated, and no receiver may go longer than the lost cycles plus one
// period less one cycle without a control word.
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
  cut = periods * PERIOD;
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
      3 * OFFSETS, cut, bound[0], bound[1], 4 * PERIOD + 16);
  for (int s = 0; s < SIDES; s++)
    if (silence_peak[s] < cut) fail($sformatf("side %0d never saw the cut", s));
  if (!loaded) begin
    traffic(1, 60);
    wait_cycles(2000);
  end
  drain_and_check();
  expect_resumed(loaded ? -1 : SIDES);
endtask
