// =============================================================================
// tb_link_drop_bound.svh
// Link drops of two heartbeat periods
// =============================================================================

// Longest run of cycles in which a side received no control word
int silence_last[SIDES] = '{-1, -1};
int silence_peak[SIDES] = '{0, 0};
bit silence_on = 0;

always @(posedge clk) begin
  if (silence_on) begin
    for (int s = 0; s < SIDES; s++) begin
      if (rx_valid[s] && rx_word[s].kind == KIND_CONTROL) begin
        if (silence_last[s] >= 0 && int'(cycle) - silence_last[s] > silence_peak[s])
          silence_peak[s] = int'(cycle) - silence_last[s];
        silence_last[s] = int'(cycle);
      end
    end
  end
end

// Both directions cut for two periods, starting at every offset from 0 to one
// period after a control word of side 0. No side may die or retrain, and no
// receiver may go longer than four periods less one cycle without a control
// word. The cut also empties the serializer line, so it loses a few words
// more than it lasts, and the bound still holds.
task automatic test_drop_two_periods(bit loaded);
  localparam int PERIOD = int'(DEFAULT_HEARTBEAT_PERIOD);
  localparam int CUT = 2 * PERIOD;
  localparam int OFFSETS = PERIOD + 1;
  wait_up();
  forbid_load = 1;
  if (loaded) traffic(1, 80);
  wait_cycles(700);
  silence_on = 1;
  for (int step = 0; step < OFFSETS; step++) begin
    do @(negedge clk); while (!(tx_valid[0] && tx_word[0].kind == KIND_CONTROL));
    wait_cycles(step);
    cut_and_restore(0, 1, 0, CUT);
    wait_cycles(400);
  end
  silence_on = 0;
  $display(
      "FIGURE link_drop_two_periods %s: longest silence %0d and %0d cycles after %0d cuts of %0d cycles, bound %0d, death after %0d",
      loaded ? "loaded" : "idle", silence_peak[0], silence_peak[1], OFFSETS, CUT, 4 * PERIOD - 1,
      4 * PERIOD + 16);
  for (int s = 0; s < SIDES; s++) begin
    if (silence_peak[s] > 4 * PERIOD - 1)
      fail($sformatf("side %0d went %0d cycles without a control word", s, silence_peak[s]));
    if (silence_peak[s] < CUT) fail($sformatf("side %0d never saw the cut", s));
  end
  drain_and_check();
  if (loaded) begin
    expect_resumed(-1);
  end else begin
    for (int s = 0; s < SIDES; s++)
      if (event_count[s][2] != 0 || event_count[s][3] != 0)
        fail($sformatf("side %0d died or retrained after a cut of %0d cycles", s, CUT));
  end
endtask
