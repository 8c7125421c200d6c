// =============================================================================
// tb_inbuf_tests.svh
// Test sequences of the input buffer testbench
// =============================================================================

// -----------------------------------------------------------------------------
// Random traffic
// -----------------------------------------------------------------------------

task automatic test_random();
  longint start;
  longint through;
  real    rate;
  send_enable = 1'b1;
  pop_enable  = 1'b1;
  start       = cycle;
  for (int phase = 0; phase < 24; phase++) begin
    send_rate  = $urandom_range(100, 30);
    pop_rate   = $urandom_range(100, 20);
    pop_mask   = (phase % 3 == 2) ? NUM_VCS'($urandom_range(15, 1)) : '1;
    max_length = (phase % 4 == 0) ? 4 : 32;
    wait_cycles(1000);
  end
  through = popped;
  rate    = real'(through) / real'(cycle - start);
  drain(20000);
  check_events(1'b1);
  check_aborts();
  require(through > 5000, "too little traffic went through");
  $display("FIGURE inbuf random traffic: %0d flits in %0d cycles, %.3f flits per cycle", through,
           cycle - start, rate);
endtask

// -----------------------------------------------------------------------------
// Full buffer and reservations
// -----------------------------------------------------------------------------

task automatic test_fill();
  int waited;
  pop_enable  = 1'b0;
  send_enable = 1'b1;
  send_rate   = 100;

  // One VC takes its reservation and the whole pool
  send_mask = 4'b0001;
  waited    = 0;
  while (charged[0] < LIMIT && waited < 5000) begin
    step();
    waited++;
  end
  require(charged[0] == LIMIT, $sformatf("VC 0 reached %0d flits, expected %0d", charged[0], LIMIT
          ));

  // The other three still get their reservations
  send_mask = 4'b1110;
  waited    = 0;
  while (total_charged() < SLOTS && waited < 5000) begin
    step();
    waited++;
  end
  send_enable = 1'b0;
  wait_cycles(20);
  for (int v = 1; v < NUM_VCS; v++) begin
    require(charged[v] == RESERVED, $sformatf(
            "VC %0d holds %0d, expected %0d", v, charged[v], RESERVED));
  end
  require(total_charged() == SLOTS, "buffer not full");
  require(expected[EV_VIOLATION] == 0 && observed[EV_VIOLATION] == 0, "violation while filling");
  for (int v = 0; v < NUM_VCS; v++) begin
    require(int'(ctrl_if.held[v]) == charged[v], $sformatf("held of VC %0d wrong", v));
  end

  // One flit beyond the credit of VC 1
  send_direct(1, next_flit(1));
  wait_cycles(4);
  require(expected[EV_VIOLATION] == 1, "no violation sent");
  require(observed[EV_VIOLATION] == 1, "violation not counted");

  drain(20000);
  check_events(1'b1);
  check_aborts();
  $display("FIGURE inbuf fill: %0d flits held, VC 0 alone %0d, others %0d each", SLOTS, LIMIT,
           RESERVED);
endtask

// -----------------------------------------------------------------------------
// Bypass latency
// -----------------------------------------------------------------------------

task automatic test_bypass();
  int worst = 0;
  pop_enable = 1'b0;
  for (int round = 0; round < 16; round++) begin
    int    v;
    int    latency;
    flit_t flit;
    v    = round % NUM_VCS;
    flit = make_flit(v, next_pid, 0, (round < 8) ? 1 : 2);
    next_pid++;
    send_direct(v, flit);
    latency = 1;
    while (!front_if.valid[v] && latency < 10) begin
      step();
      latency++;
    end
    require(front_if.valid[v] && front_if.word[v].flit == flit, $sformatf(
            "flit on VC %0d not at the front", v));
    worst = (latency > worst) ? latency : worst;
    if (round >= 8) begin
      send_direct(v, make_flit(v, flit_pid(flit), 1, 2));
    end
    pop_enable = 1'b1;
    pop_rate   = 100;
    wait_cycles(6);
    pop_enable = 1'b0;
  end
  require(worst == 1, $sformatf("bypass took %0d cycles", worst));
  drain(1000);
  check_events(1'b1);
  $display("FIGURE inbuf bypass latency: %0d cycle from input to front", worst);
endtask

// -----------------------------------------------------------------------------
// One VC at full rate
// -----------------------------------------------------------------------------

task automatic test_stream();
  longint first;
  longint settled;
  longint count;
  longint start_pops;
  longint settled_pops;
  longint lost;
  real    rate;
  pop_enable  = 1'b0;
  send_enable = 1'b1;
  send_rate   = 100;
  send_mask   = 4'b0100;
  min_length  = 8;
  max_length  = 32;
  while (charged[2] < LIMIT - 16) begin
    step();
  end
  send_enable = 1'b0;
  wait_cycles(20);

  // The pipelined switch grants again only on next_valid, and the stream
  // must settle to one flit per cycle after the first three pops
  pop_mask      = 4'b0100;
  pipelined_pop = 1'b1;
  pop_enable    = 1'b1;
  start_pops    = popped;
  while (popped == start_pops) begin
    step();
  end
  first = cycle - 1;
  while (popped < start_pops + 3) begin
    step();
  end
  settled      = cycle;
  settled_pops = popped;
  while (queue_model[2].size() > 0) begin
    step();
  end
  count = popped - start_pops;
  rate  = real'(popped - settled_pops) / real'(cycle - settled);
  lost  = (cycle - first) - count;
  require((cycle - settled) == (popped - settled_pops), $sformatf(
          "one VC streamed at %.3f flits per cycle once settled", rate));
  require(lost <= 2, $sformatf("one VC lost %0d cycles at the start of a stream", lost));

  // Streaming again through the bypass and RAM together
  send_enable = 1'b1;
  send_rate   = 100;
  start_pops  = popped;
  first       = cycle;
  wait_cycles(2000);
  require(popped - start_pops >= 1990, $sformatf(
          "cut-through stream passed %0d of 2000", popped - start_pops));
  drain(5000);
  check_events(1'b1);
  $display(
      "FIGURE inbuf back-to-back reads of one VC: %0d flits, %.3f flits per cycle settled, %0d cycles lost at start",
      count, rate, lost);
endtask

// A VC whose front packet holds its output VC, as the large build signals,
// keeps reading while its staging is full, so a switch that pops whenever the
// front is valid streams from the first pop with no cycle lost
task automatic test_granted_stream();
  longint first;
  longint start_pops;
  longint lost;
  pop_enable  = 1'b0;
  send_enable = 1'b1;
  send_rate   = 100;
  send_mask   = 4'b0100;
  min_length  = 8;
  max_length  = 32;
  while (charged[2] < LIMIT - 16) begin
    step();
  end
  send_enable = 1'b0;
  wait_cycles(20);

  granted_mask  = 4'b0100;
  pop_mask      = 4'b0100;
  pop_rate      = 100;
  pipelined_pop = 1'b0;
  pop_enable    = 1'b1;
  start_pops    = popped;
  while (popped == start_pops) begin
    step();
  end
  first = cycle - 1;
  while (queue_model[2].size() > 0) begin
    step();
  end
  lost = (cycle - first) - (popped - start_pops);
  require(lost == 0, $sformatf("granted VC lost %0d cycles in a stream of %0d flits", lost,
                               popped - start_pops));
  granted_mask = '0;
  drain(5000);
  check_events(1'b1);
  $display("FIGURE inbuf granted stream: %0d flits, %0d cycles lost", popped - start_pops, lost);
endtask

// The small build gives no grant hint, so each packet of VC 2 waits with
// its staging full and stalled until the switch takes it. Once its head
// leaves, the packet must leave one flit per cycle.
task automatic test_stalled_stream();
  int     lengths[] = '{12, 3, 8, 32, 2, 5, 16, 4, 9, 24};
  int     lost_total;
  int     worst;
  longint first;
  longint start_pops;
  pop_enable  = 1'b0;
  send_enable = 1'b0;
  foreach (lengths[i]) begin
    send_packet(2, next_pid, lengths[i], lengths[i]);
    next_pid++;
  end

  pop_mask      = 4'b0100;
  pop_rate      = 100;
  pipelined_pop = 1'b0;
  lost_total    = 0;
  worst         = 0;
  foreach (lengths[i]) begin
    int lost;

    // Wait with staging full
    wait_cycles(12);
    require(front_if.valid[2] && front_if.next_valid[2] && out_index[2] == 0, $sformatf(
            "packet %0d not waiting with two staged flits", i));
    if (queue_model[2].size() > STAGING_DEPTH) begin
      require(dut.stalled[2], $sformatf("VC 2 not stalled before packet %0d", i));
    end

    // Pop until the end flit leaves
    pop_enable = 1'b1;
    start_pops = popped;
    while (popped == start_pops) begin
      step();
    end
    first = cycle;
    while (out_index[2] != 0) begin
      step();
    end
    pop_enable = 1'b0;
    require(popped - start_pops == lengths[i], $sformatf(
            "packet %0d left with %0d flits, expected %0d", i, popped - start_pops, lengths[i]));
    lost = int'(cycle - first + 1) - lengths[i];
    lost_total += lost;
    worst = (lost > worst) ? lost : worst;
  end
  require(lost_total == 0, $sformatf(
          "stalled VC lost %0d cycles over %0d packets, at most %0d in one", lost_total,
          lengths.size(), worst));
  drain(5000);
  check_events(1'b1);
  $display("FIGURE inbuf stalled stream: %0d packets, %0d cycles lost", lengths.size(), lost_total);
endtask

// -----------------------------------------------------------------------------
// Route discard
// -----------------------------------------------------------------------------

task automatic test_discard();
  send_enable  = 1'b1;
  pop_enable   = 1'b1;
  send_rate    = 40;
  pop_rate     = 40;
  discard_rate = 8;
  wait_cycles(15000);
  drain(20000);
  check_events(1'b1);
  check_aborts();
endtask

// -----------------------------------------------------------------------------
// Upsets
// -----------------------------------------------------------------------------

// Queue up flits of one VC in RAM by holding its pops
task automatic build_queue(input int v);
  pop_mask[v] = 1'b0;
  wait_cycles(150);
endtask

int vote_target = 0;
int stage_target = 0;

task automatic inject_one(input int kind, input bit two, input int want);
  bit done;
  int v;
  done = 1'b0;
  for (int attempt = 0; attempt < 40 && !done; attempt++) begin
    v = $urandom_range(NUM_VCS - 1);
    unique case (kind)
      0: begin
        build_queue(v);
        inject_data(v, two, want, done);
        pop_mask = '1;
      end
      1: begin
        build_queue(v);
        inject_next(v, two, done);
        pop_mask = '1;
      end
      2: begin
        build_queue(v);
        pop_hold = 4;
        step();
        inject_stage(v, stage_target % STAGING_DEPTH, two, want, done);
        pop_mask = '1;
        if (done) begin
          stage_target++;
        end
      end
      3: begin
        send_enable = 1'b0;
        wait_cycles(60);
        inject_free(two, done);
        send_enable = 1'b1;
      end
      default: begin
        inject_vote(vote_target % 6, two);
        vote_target++;
        done = 1'b1;
      end
    endcase
    if (!done) begin
      wait_cycles(100);
    end
  end
  require(done, $sformatf("no place found for upset kind %0d", kind));
endtask

task automatic test_ecc(input bit two);
  int kinds;
  send_enable  = 1'b1;
  pop_enable   = 1'b1;
  send_rate    = 70;
  pop_rate     = 60;
  auto_restart = 1'b1;
  kinds        = 5;
  for (int round = 0; round < (two ? 30 : 40); round++) begin
    pipelined_pop = round[0];
    wait_cycles($urandom_range(400, 200));
    inject_one(round % kinds, two, two ? (round / kinds) % 2 : -1);
  end
  wait_cycles(3000);
  drain(20000);
  check_events(1'b0);
  check_aborts();
  foreach (stage_hits[stage]) begin
    require(stage_hits[stage] > 0, $sformatf("no upset placed in stage %0d", stage));
  end
  if (two) begin
    require(
        expected[EV_HEAD_DISCARD] > 0 && expected[EV_BODY_ERROR] > 0 && flushes > 0 && vote_target >= 6,
        "double errors did not reach every outcome");
  end else begin
    require(expected[EV_CORRECTED] >= 40 && vote_target >= 6, "too few single errors injected");
  end
endtask

// -----------------------------------------------------------------------------
// Credit violation and framing errors
// -----------------------------------------------------------------------------

task automatic test_protocol();
  pop_enable = 1'b0;

  // Body and tail with no packet open
  send_direct(0, make_flit(0, 900, 1, 3));
  send_direct(3, make_flit(3, 901, 2, 3));

  // Head while a packet is open, then a single while open
  send_direct(1, make_flit(1, 902, 0, 4));
  send_direct(1, make_flit(1, 902, 1, 4));
  send_direct(1, make_flit(1, 903, 0, 3));
  send_direct(1, make_flit(1, 903, 1, 3));
  send_direct(1, make_flit(1, 904, 0, 1));
  send_direct(1, make_flit(1, 905, 0, 2));
  send_direct(1, make_flit(1, 905, 1, 2));

  // Fill VC 2 and the pool, then overrun VC 3 in the middle of a packet
  send_enable = 1'b1;
  send_rate   = 100;
  send_mask   = 4'b0100;
  while (charged[2] < LIMIT) begin
    step();
  end
  send_mask = 4'b1000;
  while (charged[3] < RESERVED) begin
    step();
  end
  send_enable = 1'b0;
  wait_cycles(4);
  send_direct(3, make_flit(3, 906, 0, 5));
  send_direct(3, make_flit(3, 906, 1, 5));
  send_direct(3, make_flit(3, 907, 0, 3));
  require(expected[EV_VIOLATION] >= 2, "credit violations not reached");
  require(expected[EV_PROTOCOL] >= 4, "framing errors not reached");

  drain(20000);
  send_direct(3, make_flit(3, 907, 1, 3));
  send_direct(3, make_flit(3, 907, 2, 3));
  send_direct(3, make_flit(3, 908, 0, 1));
  drain(2000);
  check_events(1'b1);
  check_aborts();
endtask

// -----------------------------------------------------------------------------
// Timeout truncation
// -----------------------------------------------------------------------------

task automatic truncate_vc(input int v);
  pop_hold        = 6;
  truncate_now[v] = 1'b1;
  wait_cycles(6);
endtask

task automatic test_truncate();
  int v;
  pop_enable = 1'b0;

  // Head already left, rest of the packet still arriving
  send_direct(1, make_flit(1, 910, 0, 6));
  send_direct(1, make_flit(1, 910, 1, 6));
  send_direct(1, make_flit(1, 910, 2, 6));
  send_direct(1, make_flit(1, 910, 3, 6));
  pop_enable = 1'b1;
  pop_rate   = 100;
  wait_cycles(1);
  pop_enable = 1'b0;
  wait_cycles(4);
  truncate_vc(1);
  send_direct(1, make_flit(1, 910, 4, 6));
  send_direct(1, make_flit(1, 910, 5, 6));
  send_direct(1, make_flit(1, 911, 0, 1));

  // Head still waiting at the front
  send_direct(2, make_flit(2, 912, 0, 4));
  send_direct(2, make_flit(2, 912, 1, 4));
  wait_cycles(3);
  truncate_vc(2);
  send_direct(2, make_flit(2, 912, 2, 4));
  send_direct(2, make_flit(2, 912, 3, 4));
  send_direct(2, make_flit(2, 913, 0, 2));
  send_direct(2, make_flit(2, 913, 1, 2));
  require(expect_aborts[2] == 1, "head-waiting truncation not reached");
  drain(2000);

  // Random truncations under traffic
  send_enable = 1'b1;
  pop_enable  = 1'b1;
  send_rate   = 60;
  pop_rate    = 50;
  for (int round = 0; round < 60; round++) begin
    wait_cycles($urandom_range(200, 50));
    v           = $urandom_range(NUM_VCS - 1);
    pop_mask[v] = 1'b0;
    wait_cycles(24);

    // Like the packet timer, only a busy VC that has stopped moving
    if (timeout_if.busy[v] && cycle - last_forward[v] > 16) begin
      truncate_vc(v);
    end
    pop_mask = '1;
  end
  drain(20000);
  check_events(1'b1);
  check_aborts();
  require(expected[EV_TRUNCATION] > 20, "too few truncations");
endtask

// A timer expiry while the error end mark of a packet waits at the front
// finds that packet closed. It must neither count it again nor touch the mark.
task automatic expire_on_mark(input int v, input string what);
  int truncations;
  int waited = 0;
  while (!(front_if.valid[v] && front_if.word[v].flit.kind == KIND_ERROR) && waited < 100) begin
    step();
    waited++;
  end
  require(front_if.valid[v] && front_if.word[v].flit.kind == KIND_ERROR, $sformatf(
          "%s: no error end mark at the front of VC %0d", what, v));
  truncations = observed[EV_TRUNCATION];
  truncate_vc(v);
  wait_cycles(4);
  require(observed[EV_TRUNCATION] == truncations, $sformatf(
          "%s: packet counted again, %0d truncations for 1", what,
          observed[EV_TRUNCATION] - truncations + 1));
  require(front_if.valid[v] && front_if.word[v].flit.kind == KIND_ERROR, $sformatf(
          "%s: error end mark gone from the front of VC %0d", what, v));
endtask

task automatic test_truncate_closed();
  flit_t mark;
  pop_enable = 1'b0;

  // Timer cut after five flits left, rest of a long packet in RAM
  send_packet(1, 930, 29, 29);
  send_packet(1, 931, 6, 6);
  repeat (5) pop_front(1);
  wait_cycles(20);
  truncate_vc(1);
  require(observed[EV_TRUNCATION] == 1, "first timer cut not counted");
  expire_on_mark(1, "timer cut");
  drain(2000);

  // Packet closed by the sender with its own error end mark
  pop_enable = 1'b0;
  send_packet(2, 932, 8, 3);
  mark      = make_flit(2, 932, 3, 8);
  mark.kind = KIND_ERROR;
  send_direct(2, mark);
  send_packet(2, 933, 4, 4);
  repeat (3) pop_front(2);
  expire_on_mark(2, "sender mark");
  drain(2000);

  check_events(1'b1);
  check_aborts();
  require(expected[EV_TRUNCATION] == 1, "closed packets not reached");
endtask

// -----------------------------------------------------------------------------
// Link death
// -----------------------------------------------------------------------------

task automatic test_link_down();
  send_enable = 1'b1;
  pop_enable  = 1'b1;
  send_rate   = 80;
  pop_rate    = 50;
  for (int round = 0; round < 20; round++) begin
    wait_cycles($urandom_range(600, 100));
    send_enable = 1'b0;
    link_up     = 1'b0;
    abandon_packets();
    wait_cycles($urandom_range(40, 5));
    link_up = 1'b1;
    wait_cycles(2);
    send_enable = 1'b1;
  end
  drain(20000);
  check_events(1'b1);
  check_aborts();
  require(expected[EV_LINK_CLOSE] > 5, "too few packets cut by link death");
endtask

// -----------------------------------------------------------------------------
// Port restart
// -----------------------------------------------------------------------------

task automatic test_restart();
  int v;
  send_enable = 1'b1;
  pop_enable  = 1'b1;
  send_rate   = 80;
  pop_rate    = 40;
  for (int round = 0; round < 20; round++) begin
    wait_cycles($urandom_range(800, 200));
    send_enable = 1'b0;
    restart     = 1'b1;
    abandon_packets();
    wait_cycles($urandom_range(20, 1));

    // A flit in the first cycle after the restart
    restart = 1'b0;
    v       = $urandom_range(NUM_VCS - 1);
    send_direct(v, make_flit(v, next_pid, 0, 1));
    next_pid++;
    require(observed[EV_FLIT_IN] == expected[EV_FLIT_IN], "first flit after restart not taken");
    send_enable = 1'b1;
  end
  drain(20000);
  check_events(1'b1);
  check_aborts();
endtask

// -----------------------------------------------------------------------------
// Flits dropped on arrival
// -----------------------------------------------------------------------------

int driven_flits = 0;
int driven_heads = 0;

task automatic send_counted(input int v, input int pid, input int position, input int length);
  send_direct(v, make_flit(v, pid, position, length));
  driven_flits++;
  if (position == 0) begin
    driven_heads++;
  end
endtask

// Every flit taken from the link within its credit is one flit event, and
// every head is one packet event, whether the flit is stored or dropped
task automatic check_arrivals(input string what);
  wait_cycles(2);
  require(observed[EV_FLIT_IN] == driven_flits, $sformatf(
          "%s: %0d flit events for %0d flits", what, observed[EV_FLIT_IN], driven_flits));
  require(observed[EV_PACKET_IN] == driven_heads, $sformatf(
          "%s: %0d packet events for %0d heads", what, observed[EV_PACKET_IN], driven_heads));
endtask

task automatic wait_front(input int v);
  int waited = 0;
  while (!front_if.valid[v] && waited < 20) begin
    step();
    waited++;
  end
  require(front_if.valid[v], $sformatf("VC %0d head never reached the front", v));
endtask

task automatic test_drop_count();
  pop_enable = 1'b0;

  // Route drop of a head whose packet is still arriving
  send_counted(2, 920, 0, 6);
  send_counted(2, 920, 1, 6);
  wait_front(2);
  direct_discard    = 1'b1;
  direct_discard_vc = 2;
  step();
  for (int position = 2; position < 6; position++) begin
    send_counted(2, 920, position, 6);
  end
  check_arrivals("route drop");

  // Timer cut with the head still waiting
  send_counted(1, 921, 0, 6);
  send_counted(1, 921, 1, 6);
  send_counted(1, 921, 2, 6);
  wait_front(1);
  truncate_vc(1);
  for (int position = 3; position < 6; position++) begin
    send_counted(1, 921, position, 6);
  end
  require(expect_aborts[1] == 1, "timer cut before the head left not reached");
  check_arrivals("timer cut, head waiting");

  // Timer cut after the head left
  send_counted(3, 922, 0, 6);
  send_counted(3, 922, 1, 6);
  send_counted(3, 922, 2, 6);
  pop_front(3);
  truncate_vc(3);
  for (int position = 3; position < 6; position++) begin
    send_counted(3, 922, position, 6);
  end
  check_arrivals("timer cut, head left");
  drain(2000);

  // Restart with a packet half received, then a new packet
  pop_enable = 1'b0;
  send_counted(0, 923, 0, 6);
  send_counted(0, 923, 1, 6);
  send_counted(0, 923, 2, 6);
  restart = 1'b1;
  wait_cycles(4);
  restart = 1'b0;
  for (int position = 3; position < 6; position++) begin
    send_counted(0, 923, position, 6);
  end
  send_counted(0, 924, 0, 1);
  check_arrivals("restart");

  // Link drop with a packet half received
  send_counted(2, 925, 0, 6);
  send_counted(2, 925, 1, 6);
  send_counted(2, 925, 2, 6);
  link_up = 1'b0;
  wait_cycles(4);
  link_up = 1'b1;
  wait_cycles(2);
  for (int position = 3; position < 6; position++) begin
    send_counted(2, 925, position, 6);
  end
  check_arrivals("link drop");

  drain(2000);
  check_events(1'b1);
  check_aborts();
  require(expected[EV_TRUNCATION] == 2 && expected[EV_LINK_CLOSE] == 1,
          "drop cases not reached");
endtask

// Packets queued on every VC, some with their heads gone, then one restart.
// The counts are fixed by the stimulus and checked against the model too.
task automatic test_restart_count();
  localparam int unsigned FLUSHED = 11;
  localparam int unsigned CLOSED = 3;
  int flush_cycles;
  pop_enable = 1'b0;

  // VC 0: three whole packets and one still arriving, head waiting
  send_packet(0, 920, 2, 2);
  send_packet(0, 921, 1, 1);
  send_packet(0, 922, 4, 4);
  send_packet(0, 923, 5, 2);

  // VC 1: head left, tail queued, two packets behind it
  send_packet(1, 930, 3, 3);
  send_packet(1, 931, 1, 1);
  send_packet(1, 932, 6, 6);
  pop_front(1);

  // VC 2: head and one body left, rest still arriving, nothing queued
  send_packet(2, 940, 6, 2);
  pop_front(2);
  pop_front(2);

  // VC 3: head left with bodies queued, then five single-flit packets
  send_packet(3, 950, 4, 4);
  for (int pid = 951; pid < 956; pid++) begin
    send_packet(3, pid, 1, 1);
  end
  pop_front(3);
  wait_cycles(4);
  require(out_index[1] == 1 && out_index[2] == 2 && out_index[3] == 1 && out_index[0] == 0,
          "heads not placed as intended");

  // Restart with packets counted one per cycle
  restart = 1'b1;
  flush_cycles = 0;
  for (int i = 0; i < 12; i++) begin
    step();
    flush_cycles += events.flush ? 1 : 0;
  end
  restart = 1'b0;
  wait_cycles(20);
  require(expected[EV_FLUSH] == FLUSHED, $sformatf(
          "model expects %0d flushed packets, stimulus %0d", expected[EV_FLUSH], FLUSHED));
  require(observed[EV_FLUSH] == FLUSHED, $sformatf(
          "%0d packets counted as flushed, expected %0d", observed[EV_FLUSH], FLUSHED));
  require(observed[EV_LINK_CLOSE] == CLOSED, $sformatf(
          "%0d packets counted as closed, expected %0d", observed[EV_LINK_CLOSE], CLOSED));
  require(flush_cycles == FLUSHED, "flushed packets not counted within the restart");
  require(aborts[0] == 1 && aborts[1] == 0 && aborts[2] == 0 && aborts[3] == 0,
          "abort only for the waiting head of VC 0");

  // The rest of a removed packet is dropped and not counted again, and a
  // sender that gave one up starts the next packet without a framing error
  for (int position = 2; position < 5; position++) begin
    send_direct(0, make_flit(0, 923, position, 5));
  end
  send_packet(2, 941, 3, 3);
  send_packet(1, 933, 2, 2);
  wait_cycles(4);
  require(observed[EV_PROTOCOL] == 0, "packet after a restart taken as a framing error");
  drain(2000);
  require(observed[EV_FLUSH] == FLUSHED && observed[EV_LINK_CLOSE] == CLOSED,
          "packets counted again after the restart");
  check_events(1'b1);
  check_aborts();

  // Restarts under random traffic on every VC, counted against the model
  send_enable = 1'b1;
  pop_enable  = 1'b1;
  send_rate   = 90;
  pop_rate    = 30;
  max_length  = 8;
  for (int round = 0; round < 30; round++) begin
    wait_cycles($urandom_range(300, 60));
    pop_mask = NUM_VCS'($urandom_range(15, 0));
    wait_cycles($urandom_range(40, 5));
    send_enable = 1'b0;
    restart     = 1'b1;
    abandon_packets();
    wait_cycles($urandom_range(16, 1));
    restart = 1'b0;
    pop_mask = '1;
    send_enable = 1'b1;
  end
  drain(20000);
  check_events(1'b1);
  check_aborts();
  require(expected[EV_FLUSH] > 100 && expected[EV_LINK_CLOSE] > 10, $sformatf(
          "too few packets removed by restarts (%0d flushed, %0d closed)",
          expected[EV_FLUSH],
          expected[EV_LINK_CLOSE]
          ));
endtask

// -----------------------------------------------------------------------------
// Double error in a live free-list word
// -----------------------------------------------------------------------------

// Slots released while nothing arrives are written to the free list. A double
// error in one of those words must flush the port and request a restart.
task automatic test_free_double();
  localparam int unsigned OFFSET = 4;
  localparam int unsigned MAX_PACKETS = 12;
  int               listed;
  int               word;
  int               sent;
  bit               requested;
  logic [FREE_WORD_W-1:0] mask;
  pop_enable   = 1'b0;
  auto_restart = 1'b1;

  // Fill the free list
  for (int pid = 970; pid < 976; pid++) begin
    send_packet(1, pid, 4, 4);
  end
  wait_cycles(4);
  for (int i = 0; i < 24; i++) begin
    pop_front(1);
  end

  // VC 3: head left, rest queued
  send_packet(3, 990, 4, 4);
  pop_front(3);
  wait_cycles(8);
  listed = int'(dut.u_alloc.state_q.write_pointer - dut.u_alloc.state_q.read_pointer);
  require(listed > int'(OFFSET), $sformatf("free list holds %0d words", listed));
  require(observed[EV_FLUSH] == 0 && !ctrl_if.restart_req, "flush before the upset");

  // Two flipped bits in a word that is read after a few arrivals
  word = int'(dut.u_alloc.state_q.read_pointer[ADDR_W-1:0] + ADDR_W'(OFFSET));
  mask = FREE_WORD_W'(flip_mask(FREE_WORD_W, 1'b1));
  dut.u_alloc.u_free_ram.g_array.mem[word] = dut.u_alloc.u_free_ram.g_array.mem[word] ^ mask;

  // Whole packets until the restart request
  sent      = 0;
  requested = 1'b0;
  while (!requested && sent < int'(MAX_PACKETS)) begin
    send_packet(2, 1000 + sent, 3, 3);
    sent++;
    for (int i = 0; i < 10 && !requested; i++) begin
      requested = ctrl_if.restart_req;
      step();
    end
  end
  require(requested, $sformatf("no restart request after %0d packets", sent));
  wait_cycles(30);
  $display("FIGURE inbuf free double: flush after %0d packets, word %0d of %0d listed", sent,
           OFFSET, listed);
  require(observed[EV_FLUSH] == sent, $sformatf(
          "%0d packets counted as flushed, %0d held", observed[EV_FLUSH], sent));
  require(observed[EV_LINK_CLOSE] == 1, $sformatf(
          "%0d packets counted as closed, expected 1", observed[EV_LINK_CLOSE]));
  require(flushes == 1, "not exactly one flush");

  // The port works again after the restart
  send_packet(2, 1100, 3, 3);
  send_packet(0, 1101, 2, 2);
  drain(2000);
  check_events(1'b1);
  check_aborts();
endtask

// -----------------------------------------------------------------------------
// Arrivals around a flush
// -----------------------------------------------------------------------------

// A free-list double error flushes the port while VC 2 takes one flit per
// cycle, with a head waiting in the bypass on VC 0 and a packet whose head
// left on VC 3. Every packet whose head arrived up to and including the flush
// cycle is counted once, by the flush or by the restart after it.
int flush_edge_heads;
int flush_edge_kind;
int flush_edge_requests;
bit flush_edge_done;

// The restart request must be the flush cycle alone, because the fault unit
// holds the restart for 16 cycles from the last cycle it sees a request.
task automatic watch_flush_edge();
  flush_edge_heads    = 0;
  flush_edge_kind     = -1;
  flush_edge_requests = 0;
  flush_edge_done     = 1'b0;
  while (!flush_edge_done) begin
    @(posedge clk);
    if (in_if.valid && !ctrl_if.restart && in_if.vc == VC_W'(2) && flush_edge_kind < 0) begin
      if (in_if.flit.kind == KIND_HEAD || in_if.flit.kind == KIND_SINGLE) flush_edge_heads++;
      if (dut.port_q.flush) flush_edge_kind = int'(in_if.flit.kind);
    end
    if (ctrl_if.restart_req) begin
      flush_edge_requests++;
      if (!dut.port_q.flush) fail("restart requested outside the flush cycle");
    end
    if (ctrl_if.restart) begin
      repeat (4) begin
        @(posedge clk);
        if (ctrl_if.restart_req) flush_edge_requests++;
      end
      flush_edge_done = 1'b1;
    end
  end
endtask

task automatic test_flush_edge();
  localparam int unsigned ROUNDS = 16;
  int listed;
  int word;
  int length;
  int pid;
  int flushed_before;
  int closed_before;
  int starts_at_flush;
  int others_at_flush;
  logic [FREE_WORD_W-1:0] mask;
  auto_restart    = 1'b1;
  pid             = 2000;
  starts_at_flush = 0;
  others_at_flush = 0;
  for (int round = 0; round < ROUNDS; round++) begin
    pop_enable = 1'b0;

    // Free list filled through VC 1
    for (int n = 0; n < 6; n++) begin
      send_packet(1, pid, 4, 4);
      pid++;
    end
    wait_cycles(4);
    for (int i = 0; i < 24; i++) begin
      pop_front(1);
    end

    // Head waiting in the bypass, and a packet whose head left
    send_packet(0, pid, 1, 1);
    pid++;
    send_packet(3, pid, 3, 3);
    pid++;
    pop_front(3);
    wait_cycles(8);
    listed = int'(dut.u_alloc.state_q.write_pointer - dut.u_alloc.state_q.read_pointer);
    require(listed > 8, $sformatf("free list holds %0d words", listed));
    flushed_before = observed[EV_FLUSH];
    closed_before  = observed[EV_LINK_CLOSE];

    word = int'(dut.u_alloc.state_q.read_pointer[ADDR_W-1:0] + ADDR_W'($urandom_range(7, 2)));
    mask = FREE_WORD_W'(flip_mask(FREE_WORD_W, 1'b1));
    dut.u_alloc.u_free_ram.g_array.mem[word] = dut.u_alloc.u_free_ram.g_array.mem[word] ^ mask;

    // One flit per cycle on VC 2 until the restart
    fork
      watch_flush_edge();
    join_none
    while (!restart) begin
      length = $urandom_range(3, 1);
      for (int position = 0; position < length && !restart; position++) begin
        send_direct(2, make_flit(2, pid, position, length));
      end
      pid++;
    end
    wait (flush_edge_done);
    wait_cycles(20);
    require(flush_edge_kind >= 0, "no VC 2 flit arrived in the flush cycle");
    require(flush_edge_requests == 1, $sformatf("round %0d: restart requested in %0d cycles",
                                                round, flush_edge_requests));
    if (flush_edge_kind == int'(KIND_HEAD) || flush_edge_kind == int'(KIND_SINGLE))
      starts_at_flush++;
    else others_at_flush++;
    require(observed[EV_FLUSH] - flushed_before == flush_edge_heads + 1, $sformatf(
            "round %0d: %0d packets counted as flushed, %0d VC 2 heads up to the flush and one bypass head",
            round, observed[EV_FLUSH] - flushed_before, flush_edge_heads));
    require(observed[EV_LINK_CLOSE] - closed_before == 1, $sformatf(
            "round %0d: %0d packets counted as closed, expected 1", round,
            observed[EV_LINK_CLOSE] - closed_before));
    drain(2000);
  end
  require(starts_at_flush > 0 && others_at_flush > 0, $sformatf(
          "flush cycle met %0d heads and %0d other flits, both needed", starts_at_flush,
          others_at_flush));
  $display("FIGURE inbuf flush edge: %0d rounds, %0d heads and %0d other flits in the flush cycle",
           ROUNDS, starts_at_flush, others_at_flush);
  check_events(1'b1);
  check_aborts();
endtask

// -----------------------------------------------------------------------------
// Staging landings
// -----------------------------------------------------------------------------

// The first read of a full VC is dropped when it lands. The read issued in
// that cycle must be cancelled, or a pop in the next cycle would let the
// successor into staging ahead of the dropped flit.
task automatic test_land_drop();
  bit     reached = 1'b0;
  bit     cancelled = 1'b0;
  longint land_cycle = 0;
  pop_enable = 1'b0;
  fork
    begin
      while (!reached) begin
        @(negedge clk);
        #2;
        if (dut.land[2] && !dut.accept[2] && dut.read_issue && (dut.read_vc == VC_W'(2))) begin
          reached       = 1'b1;
          land_cycle    = cycle;
          direct_pop    = 1'b1;
          direct_pop_vc = 2;
          @(negedge clk);
          #2;
          cancelled = front_if.pop && dut.port_q.read_valid && dut.port_q.read_squash
              && (dut.port_q.read_vc == VC_W'(2)) && !dut.land[2];
        end
      end
    end
  join_none
  send_packet(2, next_pid, 12, 12);
  next_pid++;
  wait_cycles(10);
  require(reached, "no landing dropped with a read issued in its cycle");
  require(cancelled, "read issued with a dropped landing was not cancelled before the pop");
  $display("REACHED inbuf_land_drop: landing dropped in cycle %0d with a read issued, pop in cycle %0d, that read cancelled",
           land_cycle, land_cycle + 1);
  drain(2000);
  check_events(1'b1);
endtask

// A read is in flight when its packet is removed. A restart blocks the
// landing, and a truncation or route discard drains the landed flit.
task automatic test_land_removed();
  bit     reached = 1'b0;
  bit     blocked = 1'b0;
  longint restart_cycle = 0;
  int     drained_landings [2];

  // Restart in the landing cycle
  pop_enable    = 1'b0;
  send_packet(1, next_pid, 16, 16);
  next_pid++;
  pop_mask   = 4'b0010;
  pop_rate   = 100;
  pop_enable = 1'b1;
  fork
    begin
      while (!reached) begin
        @(negedge clk);
        #2;
        if (dut.read_issue && (dut.read_vc == VC_W'(1)) && !restart) begin
          reached       = 1'b1;
          restart       = 1'b1;
          restart_cycle = cycle + 1;
          @(negedge clk);
          #2;
          blocked = ctrl_if.restart && dut.port_q.read_valid && !dut.port_q.read_squash
              && (dut.port_q.read_vc == VC_W'(1)) && !dut.land[1];
        end
      end
    end
  join_none
  wait_cycles(20);
  pop_enable = 1'b0;
  abandon_packets();
  wait_cycles(8);
  restart = 1'b0;
  require(reached && blocked, "restart did not meet a landing read");
  send_packet(1, next_pid, 6, 6);
  next_pid++;
  drain(2000);

  // Truncation and route discard with reads landing during the drain
  for (int kind = 0; kind < 2; kind++) begin
    int     v;
    longint start;
    v = 2 + kind;
    drained_landings[kind] = 0;
    pop_enable = 1'b0;
    send_packet(v, next_pid, 20, 20);
    send_packet(v, next_pid + 1, 3, 3);
    next_pid += 2;
    wait_cycles(4);
    if (kind == 0) begin
      pop_front(v);
      pop_front(v);
      truncate_vc(v);
    end else begin
      direct_discard    = 1'b1;
      direct_discard_vc = v;
      step();
    end
    start = cycle;
    while (cycle < start + 40) begin
      @(negedge clk);
      #2;
      unique case (v)
        2: if (dut.g_vc[2].u_vc.state_q.draining && dut.accept[2]) drained_landings[kind]++;
        default: if (dut.g_vc[3].u_vc.state_q.draining && dut.accept[3]) drained_landings[kind]++;
      endcase
    end
    require(drained_landings[kind] > 0, $sformatf(
            "no read landed while VC %0d was drained", v));
    drain(2000);
  end
  check_events(1'b1);
  check_aborts();
  $display("REACHED inbuf_land_removed: restart in cycle %0d blocked a landing read, %0d reads landed during a truncation drain and %0d during a discard drain",
           restart_cycle, drained_landings[0], drained_landings[1]);
endtask

// A flit arrives at a VC with one free stage in the cycle in which a read of
// that VC lands. It must go to RAM behind the landed flit.
task automatic test_land_bypass();
  bit     reached = 1'b0;
  bit     met = 1'b0;
  longint meet_cycle = 0;
  flit_t  late_flit;
  pop_enable = 1'b0;
  send_packet(1, next_pid, 12, 5);
  wait_cycles(6);
  late_flit = make_flit(1, next_pid, 5, 12);
  fork
    begin
      while (!reached) begin
        @(negedge clk);
        #2;
        if (dut.read_issue && (dut.read_vc == VC_W'(1)) && (dut.staged[1] == 3'd3)) begin
          reached      = 1'b1;
          direct_valid = 1'b1;
          direct_vc    = 1;
          direct_flit  = late_flit;
          @(negedge clk);
          #2;
          meet_cycle = cycle;
          met = in_if.valid && dut.land[1] && dut.accept[1] && (dut.staged[1] == 3'd3)
              && dut.to_ram[1] && !front_if.pop;
        end
      end
    end
  join_none
  pop_front(1);
  wait_cycles(6);
  require(reached && met, "arrival did not meet a landing with one free stage");
  for (int position = 6; position < 12; position++) begin
    send_direct(1, make_flit(1, next_pid, position, 12));
  end
  next_pid++;
  $display("REACHED inbuf_land_bypass: arrival and landing met in cycle %0d with three flits staged",
           meet_cycle);
  drain(2000);
  check_events(1'b1);
endtask

// -----------------------------------------------------------------------------
// Read port sharing
// -----------------------------------------------------------------------------

// One VC waits with four flits staged and four in RAM. Another VC sends a
// packet that leaves just before the first VC is granted, and its next
// packet waits in RAM. The first VC is popped as a pipelined switch would,
// and its idle cycles are counted. With starve set, the reads of the other
// VC are held off while its packet leaves, as if other VCs took the read
// port, so that its staging is empty when the first VC is granted.
task automatic share_reads(input int stream_vc, input int fill_vc, input bit starve,
                           output int idle);
  longint first;
  pop_enable = 1'b0;
  send_packet(fill_vc, next_pid, 4, 4);
  send_packet(fill_vc, next_pid + 1, 6, 6);
  send_packet(stream_vc, next_pid + 2, 8, 8);
  next_pid += 3;
  wait_cycles(10);
  require(dut.staged[stream_vc] == 3'd4 && dut.stalled[stream_vc], "streaming VC not waiting full");

  if (starve) begin
    unique case (fill_vc)
      1: force dut.fetchable[1] = '0;
      default: force dut.fetchable[3] = '0;
    endcase
  end
  for (int i = 0; i < 4; i++) begin
    pop_front(fill_vc);
  end
  if (starve) begin
    require(dut.staged[fill_vc] == 3'd0, "other VC staging not empty at the grant");
    unique case (fill_vc)
      1: release dut.fetchable[1];
      default: release dut.fetchable[3];
    endcase
  end
  pop_mask      = '0;
  pop_mask[stream_vc] = 1'b1;
  pipelined_pop = 1'b1;
  pop_enable    = 1'b1;
  step();
  require(last_pop && last_pop_vc == stream_vc, "streaming VC not popped after the other tail");
  first = cycle;
  while (out_index[stream_vc] != 0 && cycle < first + 40) begin
    step();
  end
  idle = int'(cycle - first) + 1 - 8;
  pop_enable    = 1'b0;
  pipelined_pop = 1'b0;
  pop_mask      = '1;
  drain(2000);
endtask

task automatic test_read_share();
  int idle[2][2];
  for (int starve = 0; starve < 2; starve++) begin
    share_reads(2, 3, starve[0], idle[starve][0]);
    share_reads(2, 1, starve[0], idle[starve][1]);
  end
  check_events(1'b1);
  $display("FIGURE inbuf read sharing: streaming VC 2 idle cycles in 8 flits, VC 3 filling %0d, VC 1 filling %0d, and with the other staging empty at the grant %0d and %0d",
           idle[0][0], idle[0][1], idle[1][0], idle[1][1]);
endtask

// -----------------------------------------------------------------------------
// Selection
// -----------------------------------------------------------------------------

task automatic run_test();
  unique case (test_name)
    "inbuf_random":        test_random();
    "inbuf_fill":          test_fill();
    "inbuf_bypass":        test_bypass();
    "inbuf_stream":        test_stream();
    "inbuf_granted_stream": test_granted_stream();
    "inbuf_stalled_stream": test_stalled_stream();
    "inbuf_discard":       test_discard();
    "inbuf_ecc_single":    test_ecc(1'b0);
    "inbuf_ecc_double":    test_ecc(1'b1);
    "inbuf_protocol":      test_protocol();
    "inbuf_truncate":      test_truncate();
    "inbuf_truncate_closed": test_truncate_closed();
    "inbuf_link_down":     test_link_down();
    "inbuf_restart":       test_restart();
    "inbuf_restart_count": test_restart_count();
    "inbuf_free_double":   test_free_double();
    "inbuf_flush_edge":    test_flush_edge();
    "inbuf_land_drop":     test_land_drop();
    "inbuf_land_removed":  test_land_removed();
    "inbuf_land_bypass":   test_land_bypass();
    "inbuf_read_share":    test_read_share();
    "inbuf_drop_count":    test_drop_count();
    default:               fail($sformatf("unknown test %s", test_name));
  endcase
endtask
