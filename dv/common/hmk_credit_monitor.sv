// =============================================================================
// hmk_credit_monitor.sv
// Per-VC credit sum of one link, every cycle
// =============================================================================

module hmk_credit_monitor
  import hmk_pkg::*;
#(
    parameter string    SIDE0   = "router",
    parameter string    SIDE1   = "endpoint",
    // Sides whose input buffer a port restart empties
    parameter bit [1:0] FLUSHES = 2'b01
) (
    input logic                                 clk,
    input longint unsigned                      cycle,
    input logic                                 enable,
    input logic [1:0]                           in_reset,
    input logic [1:0]                           restart,
    input logic [1:0]                           tapped,
    input logic [1:0]                           counted,
    input logic [1:0]                           link_up,
    input logic [1:0]                           tx_valid,
    input link_word_t                           tx_word         [2],
    input logic [1:0]                           rx_valid,
    input link_word_t                           rx_word         [2],
    input logic [1:0]                           flit_sent,
    input logic [1:0][VC_W-1:0]                 flit_sent_vc,
    input logic [1:0]                           flit_received,
    input logic [1:0][VC_W-1:0]                 flit_received_vc,
    input logic [1:0]                           credit_received,
    input logic [1:0][VC_W-1:0]                 credit_received_vc,
    input logic [1:0]                           credit_returned,
    input logic [1:0][VC_W-1:0]                 credit_returned_vc,
    input logic [1:0]                           mirror_load,
    input logic [1:0][NUM_VCS-1:0][HELD_W-1:0]  mirror_count,
    input logic [1:0][NUM_VCS-1:0][HELD_W-1:0]  buffered,
    input int                                   count           [2][NUM_VCS]
);

  localparam int unsigned SEQ_SPACE = 256;
  localparam int unsigned VC_LIMIT = VC_RESERVED + SHARED_POOL;
  localparam int NO_SEQ = -1;

  // A credit handed to the transmitter can miss the words already in its
  // pipeline, so a new data word without a credit is an error only once a
  // credit has waited this long
  localparam int unsigned CREDIT_SLACK = 8;

  // Both sides up this long after a lost state, and one has not loaded its
  // count
  localparam int unsigned LOAD_LIMIT = 300;

  localparam int unsigned HISTORY = 24;

  // A good INIT or INIT_ACK at the receive pins is applied no sooner than
  // this many cycles later (input register, result register, taken info)
  localparam int unsigned APPLY_CYCLES = 3;
  localparam int unsigned ARRIVALS = 8;

  // ---------------------------------------------------------------------------
  // CRC context of a transmitted word
  // ---------------------------------------------------------------------------

  function automatic logic [7:0] crc8(input logic [7:0] context_value, input logic [71:0] body);
    logic [79:0] message;
    logic [7:0]  crc;
    message = {context_value, body};
    crc = '0;
    for (int i = 79; i >= 0; i--) crc = {crc[6:0], 1'b0} ^ ((crc[7] ^ message[i]) ? CRC_POLY : 8'h00);
    return crc;
  endfunction

  // The CRC has a zero start and is linear, and x^72 is invertible modulo the
  // polynomial, so the context of an unaltered word follows from its CRC
  int unsigned context_of_crc[SEQ_SPACE];

  initial for (int c = 0; c < SEQ_SPACE; c++) context_of_crc[crc8(8'(c), '0)] = c;

  function automatic int unsigned context_of(input link_word_t word);
    return context_of_crc[word.crc ^ crc8(8'h00, word[LINK_BODY_W-1:0])];
  endfunction

  function automatic bit may_send(input int counts[NUM_VCS], input int unsigned vc);
    int excess;
    if (counts[vc] < VC_RESERVED) return 1'b1;
    excess = 0;
    for (int v = 0; v < NUM_VCS; v++) if (counts[v] > VC_RESERVED) excess += counts[v] - VC_RESERVED;
    return excess < SHARED_POOL;
  endfunction

  function automatic string side_name(input int unsigned side);
    return side == 0 ? SIDE0 : SIDE1;
  endfunction

  function automatic string direction_name(input int unsigned sender);
    return $sformatf("%s to %s", side_name(sender), side_name(1 - sender));
  endfunction

  function automatic void stop(input string message);
    string test;
    if (!$value$plusargs("test=%s", test)) test = "?";
    show_history();
    $display("ERROR %0d: credit monitor: %s", cycle, message);
    $display("TEST FAILED %s: credit monitor: %s", test, message);
    $fatal(1, "credit invariant broken");
  endfunction

  // ---------------------------------------------------------------------------
  // State per side and per direction
  // ---------------------------------------------------------------------------

  // Transmit stream of each side, decoded from its pins
  link_word_t      last_word     [2];
  int              next_seq      [2];
  bit              sent_data     [2];
  int              token         [2];

  // Credits handed to the side's transmitter and not yet sent on its pins
  int              pending       [2][NUM_VCS];
  longint unsigned pending_since [2][$];

  // Count rebuilt for a side that does not give its own
  int              count_model   [2][NUM_VCS];

  // Flits delivered to the side's buffer less credits it returned
  int              buffer_events [2][NUM_VCS];
  int unsigned     buffer_off    [2];

  // Receive model of a side without taps: the expected number at its pins
  int unsigned     expected      [2];

  // Direction terms, indexed by the sending side. Sender terms restart at
  // the sender's count load, the receiver's credits at the receiver's load.
  int              flits_sent    [2][NUM_VCS];
  int              flits_accepted[2][NUM_VCS];
  int              credits_sent  [2][NUM_VCS];
  int              credits_taken [2][NUM_VCS];
  bit              suspended     [2];
  bit              load_wanted   [2][2];
  bit              up_since_load [2];
  bit              was_up        [2];
  longint unsigned left_up       [2];
  longint unsigned last_load     [2];
  bit              restarted     [2];
  int unsigned     both_up       [2];
  bit              blind         [2];

  // Training token and cycle of the good INIT and INIT_ACK words lately at
  // the side's receive pins
  int              arrived_token [2][$];
  longint unsigned arrived_cycle [2][$];

  longint unsigned checked       [2];
  int unsigned     loads         [2];
  int unsigned     worst_flits   [2];
  int unsigned     worst_credits [2];
  int unsigned     worst_pending [2];

  initial begin
    for (int s = 0; s < 2; s++) begin
      checked[s] = 0;
      loads[s] = 0;
      worst_flits[s] = 0;
      worst_credits[s] = 0;
      worst_pending[s] = 0;
      buffer_off[s] = 0;
      blind[s] = 0;
      was_up[s] = 0;
      left_up[s] = 0;
      last_load[s] = 0;
      clear_side(s);
    end
  end

  // A side without taps shows no load, and the one it makes after reset is
  // a load of zero counts
  function automatic void suspend(input int unsigned sender);
    load_wanted[sender][0] = tapped[0];
    load_wanted[sender][1] = tapped[1];
    suspended[sender] = tapped != 2'b00;
    both_up[sender] = 0;
  endfunction

  function automatic void clear_side(input int unsigned side);
    up_since_load[side] = 0;
    restarted[side] = 0;
    next_seq[side] = NO_SEQ;
    sent_data[side] = 0;
    token[side] = -1;
    expected[side] = 0;
    arrived_token[side].delete();
    arrived_cycle[side].delete();
    pending_since[side].delete();
    for (int v = 0; v < NUM_VCS; v++) begin
      pending[side][v] = 0;
      count_model[side][v] = 0;
      buffer_events[side][v] = 0;
    end
    for (int s = 0; s < 2; s++) begin
      suspend(s);
      for (int v = 0; v < NUM_VCS; v++) begin
        flits_sent[s][v] = 0;
        flits_accepted[s][v] = 0;
        credits_sent[s][v] = 0;
        credits_taken[s][v] = 0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // The sum
  // ---------------------------------------------------------------------------

  // count[v] of the sender = flits in flight + held[v] of the receiver +
  // credits in flight. The receiver's held[v] is the flits delivered to its
  // buffer less the credits the buffer returned, plus the credits its
  // transmitter has not sent yet. Without taps on the receiver the held term
  // is only bounded.
  function automatic void check_direction(input int unsigned sender);
    int unsigned receiver;
    int          sender_count;
    int          flits_in_flight;
    int          credits_in_flight;
    int          held;
    receiver = 1 - sender;
    for (int v = 0; v < NUM_VCS; v++) begin
      sender_count = counted[sender] ? count[sender][v] : count_model[sender][v];
      flits_in_flight = flits_sent[sender][v] - flits_accepted[sender][v];
      credits_in_flight = credits_sent[sender][v] - credits_taken[sender][v];
      if (flits_in_flight < 0)
        stop($sformatf("%s vc %0d: %0d more flits accepted than sent", direction_name(sender), v,
                       -flits_in_flight));
      if (credits_in_flight < 0)
        stop($sformatf("%s vc %0d: %0d more credits accepted than sent back",
                       direction_name(sender), v, -credits_in_flight));
      if (tapped[receiver]) begin
        held = buffer_events[receiver][v] + pending[receiver][v];
        if (sender_count != flits_in_flight + held + credits_in_flight)
          stop($sformatf(
               "%s vc %0d: count %0d != flits in flight %0d + held %0d (buffer %0d, pending %0d) + credits in flight %0d",
               direction_name(sender), v, sender_count, flits_in_flight, held,
               buffer_events[receiver][v], pending[receiver][v], credits_in_flight));
      end else begin
        held = sender_count - flits_in_flight - credits_in_flight;
        if (held < 0 || held > VC_LIMIT)
          stop($sformatf(
               "%s vc %0d: count %0d - flits in flight %0d - credits in flight %0d leaves held %0d outside 0 to %0d",
               direction_name(sender), v, sender_count, flits_in_flight, credits_in_flight, held,
               VC_LIMIT));
      end
      if (flits_in_flight > worst_flits[sender]) worst_flits[sender] = flits_in_flight;
      if (credits_in_flight > worst_credits[sender]) worst_credits[sender] = credits_in_flight;
    end
    checked[sender]++;
  endfunction

  // The buffer's own count (port_ctrl.held) should equal its flits delivered
  // less credits returned. The router's buffer takes a flit off its count in
  // the cycle its credit is on return_credit, and the endpoint model a cycle
  // later. The count is not part of the credit rule, which the INIT held
  // counts check, so a difference is reported once and counted.
  function automatic void check_buffer(input int unsigned side);
    int own;
    int returning;
    for (int v = 0; v < NUM_VCS; v++) begin
      own = int'(buffered[side][v]);
      returning = (credit_returned[side] && credit_returned_vc[side] == VC_W'(v)) ? 1 : 0;
      if (own != buffer_events[side][v] && own != buffer_events[side][v] - returning) begin
        if (buffer_off[side] == 0)
          $display("NOTE  %0d: credit monitor: %s vc %0d: buffer held count %0d, flits delivered less credits returned %0d",
                   cycle, side_name(side), v, own, buffer_events[side][v]);
        buffer_off[side]++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Events of one side
  // ---------------------------------------------------------------------------

  function automatic void send_flit(input int unsigned side, input int unsigned vc);
    if (!counted[side]) begin
      if (!may_send(count_model[side], vc))
        stop($sformatf("%s vc %0d: flit sent beyond the credit rule, counts %0d %0d %0d %0d",
                       direction_name(side), vc, count_model[side][0], count_model[side][1],
                       count_model[side][2], count_model[side][3]));
      count_model[side][vc]++;
    end
    flits_sent[side][vc]++;
  endfunction

  function automatic void take_credit(input int unsigned side, input int unsigned vc);
    if (!counted[side]) begin
      if (count_model[side][vc] <= 0)
        stop($sformatf("%s vc %0d: credit accepted with no flit outstanding",
                       direction_name(side), vc));
      count_model[side][vc]--;
    end
    credits_taken[side][vc]++;
  endfunction

  function automatic void accept_flit(input int unsigned side, input int unsigned vc);
    flits_accepted[1-side][vc]++;
    buffer_events[side][vc]++;
  endfunction

  // Data words whose number is the next one are new, any other must lie in
  // the replay window
  function automatic void transmit(input int unsigned side, input link_word_t word);
    init_msg_t   init;
    int unsigned seq;
    int unsigned behind;

    last_word[side] = word;
    if (word.kind == KIND_CONTROL) begin
      init = word.payload;
      if (init.ctype != CTRL_INIT && init.ctype != CTRL_INIT_ACK) return;

      // A new training token or an INIT after data words is a retrain
      if (!tapped[side] && sent_data[side] && !blind[0] &&
          (init.ctype == CTRL_INIT || token[side] != int'(word.vc))) begin
        $display("NOTE  %0d: credit monitor: %s retrains, and without taps its count load is not seen, so the link is no longer checked",
                 cycle, side_name(side));
        blind[0] = 1;
        blind[1] = 1;
      end
      token[side] = int'(word.vc);

      // Held counts in an INIT are those of the training side, which
      // accepts and sends nothing until it is up
      if (tapped[side] && init.ctype == CTRL_INIT && !in_reset[side])
        for (int v = 0; v < NUM_VCS; v++)
        if (int'(init.held[v]) != buffer_events[side][v] + pending[side][v])
          stop($sformatf("%s INIT vc %0d: held %0d, buffer %0d + pending credits %0d",
                         side_name(side), v, init.held[v], buffer_events[side][v],
                         pending[side][v]));
      return;
    end
    if (word.kind == KIND_RESERVED) stop($sformatf("%s sent a reserved kind", side_name(side)));

    seq = context_of(word);
    sent_data[side] = 1;
    if (next_seq[side] != NO_SEQ && seq != next_seq[side]) begin
      behind = (next_seq[side] - seq + SEQ_SPACE) % SEQ_SPACE;
      if (behind == 0 || behind > REPLAY_DEPTH)
        stop($sformatf("%s sent data word %0d outside its window, next new number %0d",
                       side_name(side), seq, next_seq[side]));
      return;
    end
    next_seq[side] = (seq + 1) % SEQ_SPACE;

    if (word.credit_valid) begin
      if (tapped[side]) begin
        pending[side][word.credit_vc]--;
        if (pending[side][word.credit_vc] < 0)
          stop($sformatf("%s sent a vc %0d credit that its buffer never returned",
                         side_name(side), word.credit_vc));
        void'(pending_since[side].pop_front());
      end
      credits_sent[1-side][word.credit_vc]++;
    end else if (tapped[side] && pending_since[side].size() != 0 &&
                 cycle - pending_since[side][0] > CREDIT_SLACK) begin
      stop($sformatf("%s sent data word %0d without a credit while one waited %0d cycles",
                     side_name(side), seq, cycle - pending_since[side][0]));
    end
    if (!tapped[side] && word.kind != KIND_NULL) send_flit(side, word.vc);
  endfunction

  // Without taps a word is taken as accepted when it passes the CRC with the
  // expected number. Each number passes once, so nothing is taken twice, but
  // a word can be taken before the training receiver really accepts it.
  function automatic void receive(input int unsigned side, input link_word_t word);
    if (word.kind > KIND_ERROR || word.crc != crc8(8'(expected[side]), word[LINK_BODY_W-1:0]))
      return;
    expected[side] = (expected[side] + 1) % SEQ_SPACE;
    if (word.kind != KIND_NULL) accept_flit(side, word.vc);
    if (word.credit_valid) take_credit(side, word.credit_vc);
  endfunction

  // A side loads again for every peer INIT it takes before it is up. Until
  // it is up it sends and takes nothing, so such a load restarts no term and
  // asks nothing of the peer. A load after the side was up starts a new
  // lost state, which both sides must load for.
  //
  // A peer load made before the side left UP came from an INIT_ACK of an
  // older attempt of the side, for example one still in flight when the peer
  // restarted, so the peer must load once more even when the check is
  // already waiting for other loads.
  function automatic void load(input int unsigned side);
    int unsigned peer;
    string       repeated;
    int          stale;
    peer = 1 - side;
    loads[side]++;
    repeated = "";
    if (!up_since_load[side]) repeated = ", again before it is up";
    $display("NOTE  %0d: credit monitor: %s loads its count with %0d %0d %0d %0d%s", cycle,
             side_name(side), mirror_count[side][0], mirror_count[side][1], mirror_count[side][2],
             mirror_count[side][3], repeated);
    for (int v = 0; v < NUM_VCS; v++) begin
      count_model[side][v] = int'(mirror_count[side][v]);
      flits_sent[side][v] = 0;
      flits_accepted[side][v] = 0;
      credits_taken[side][v] = 0;
      credits_sent[peer][v] = 0;
    end
    next_seq[side] = NO_SEQ;
    if (up_since_load[side]) begin
      if (!suspended[side]) suspend(side);
      if (!suspended[peer]) suspend(peer);
      if (last_load[peer] < left_up[side] && tapped[peer] &&
          !(load_wanted[0][peer] && load_wanted[1][peer])) begin
        $display("NOTE  %0d: credit monitor: %s loaded before %s left UP, and must load again",
                 cycle, side_name(peer), side_name(side));
        for (int s = 0; s < 2; s++) begin
          load_wanted[s][peer] = 1'b1;
          suspended[s] = 1'b1;
          both_up[s] = 0;
        end
      end
    end
    last_load[side] = cycle;
    up_since_load[side] = 0;
    load_wanted[side][side] = 0;
    load_wanted[peer][side] = 0;

    // An INIT_ACK formed in the peer's last cycles up can reach the side after
    // the peer has begun a new attempt. The side must then load once more.
    stale = loaded_token(side);
    if (stale >= 0 && token[peer] >= 0 && stale != token[peer]) begin
      $display("NOTE  %0d: credit monitor: %s loaded from token %0d, %s now trains with token %0d, and must load again",
               cycle, side_name(side), stale, side_name(peer), token[peer]);
      for (int s = 0; s < 2; s++) begin
        load_wanted[s][side] = 1'b1;
        suspended[s] = 1'b1;
        both_up[s] = 0;
      end
    end

    for (int s = 0; s < 2; s++) if (!load_wanted[s][0] && !load_wanted[s][1]) suspended[s] = 0;
  endfunction

  // The transmit register keeps the word formed in the cycle before a
  // restart, and the restart keeps it off the pins. A new data word there
  // took its credit from the pending ones into the replay buffer, which the
  // bring-up discards, so the credit leaves the pending term unsent.
  function automatic void hold_back(input int unsigned side);
    link_word_t word;
    word = tx_word[side];
    if (word == last_word[side] || word.kind == KIND_CONTROL || word.kind == KIND_RESERVED ||
        !word.credit_valid)
      return;
    if (next_seq[side] != NO_SEQ && context_of(word) != next_seq[side]) return;
    $display("NOTE  %0d: credit monitor: %s holds back data word %0d with a vc %0d credit", cycle,
             side_name(side), context_of(word), word.credit_vc);
    pending[side][word.credit_vc]--;
    if (pending[side][word.credit_vc] < 0)
      stop($sformatf("%s held back a vc %0d credit that its buffer never returned",
                     side_name(side), word.credit_vc));
    void'(pending_since[side].pop_front());
  endfunction

  function automatic void arrive(input int unsigned side, input link_word_t word);
    init_msg_t init;
    init = word.payload;
    if (word.kind != KIND_CONTROL || word.crc != crc8(8'h00, word[LINK_BODY_W-1:0]) ||
        (init.ctype != CTRL_INIT && init.ctype != CTRL_INIT_ACK))
      return;
    arrived_token[side].push_back(int'(word.vc));
    arrived_cycle[side].push_back(cycle);
    if (arrived_token[side].size() > ARRIVALS) begin
      void'(arrived_token[side].pop_front());
      void'(arrived_cycle[side].pop_front());
    end
  endfunction

  // Token of the peer word that a load in this cycle applies, or -1
  function automatic int loaded_token(input int unsigned side);
    for (int k = arrived_token[side].size() - 1; k >= 0; k--)
    if (arrived_cycle[side][k] + APPLY_CYCLES <= cycle) return arrived_token[side][k];
    return -1;
  endfunction

  // A restart loses the side's state. Its link drops the credits its buffer
  // offers meanwhile, and a side that flushes on restart holds nothing after
  // it.
  function automatic void restarting(input int unsigned side);
    if (!restarted[side]) begin
      $display("NOTE  %0d: credit monitor: %s restarts", cycle, side_name(side));
      if (tapped[side]) hold_back(side);
    end
    if (!suspended[0]) suspend(0);
    if (!suspended[1]) suspend(1);
    if (FLUSHES[side]) for (int v = 0; v < NUM_VCS; v++) buffer_events[side][v] = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Recent events, shown when the sum breaks
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned cycle;
    logic [1:0]      tx_valid;
    link_word_t      tx_word  [2];
    bit              events   [2][5];
    logic [VC_W-1:0] vcs      [2][5];
    int              held     [2][NUM_VCS];
    int              counts   [2][NUM_VCS];
  } moment_t;

  moment_t history[$];

  function automatic void record();
    moment_t moment;
    moment.cycle = cycle;
    moment.tx_valid = tx_valid;
    for (int side = 0; side < 2; side++) begin
      moment.tx_word[side] = tx_word[side];
      moment.events[side] = '{flit_sent[side], flit_received[side], credit_received[side],
                              credit_returned[side], mirror_load[side]};
      moment.vcs[side] = '{flit_sent_vc[side], flit_received_vc[side], credit_received_vc[side],
                           credit_returned_vc[side], 2'b0};
      for (int v = 0; v < NUM_VCS; v++) begin
        moment.held[side][v] = int'(buffered[side][v]);
        moment.counts[side][v] = counted[side] ? count[side][v] : count_model[side][v];
      end
    end
    history.push_back(moment);
    if (history.size() > HISTORY) void'(history.pop_front());
  endfunction

  function automatic string describe_word(input logic valid, input link_word_t word);
    if (!valid) return "-";
    if (word.kind == KIND_CONTROL) return $sformatf("ctl%0d", word.payload[47:45]);
    return $sformatf("k%0d v%0d s%0d%s", word.kind, word.vc, context_of(word),
                     word.credit_valid ? $sformatf(" c%0d", word.credit_vc) : "");
  endfunction

  function automatic void show_history();
    string names[5] = '{"sent", "recv", "cred", "ret", "load"};
    foreach (history[i]) begin
      string line;
      line = $sformatf("credit monitor history %0d:", history[i].cycle);
      for (int side = 0; side < 2; side++) begin
        line = {line, $sformatf(" | %s tx %s", side_name(side),
                                describe_word(history[i].tx_valid[side], history[i].tx_word[side]))};
        for (int e = 0; e < 5; e++)
        if (history[i].events[side][e]) line = {line, $sformatf(" %s%0d", names[e], history[i].vcs[side][e])};
        line = {line, $sformatf(" held %0d %0d %0d %0d count %0d %0d %0d %0d",
                                history[i].held[side][0], history[i].held[side][1],
                                history[i].held[side][2], history[i].held[side][3],
                                history[i].counts[side][0], history[i].counts[side][1],
                                history[i].counts[side][2], history[i].counts[side][3])};
      end
      $display("%s", line);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Every cycle: check the state of this cycle, then add its events
  // ---------------------------------------------------------------------------

  // Sampled on the falling edge, after every flop and bench model has moved.
  // A load restarts the terms after the side's other events of its cycle,
  // and the side's first data word after it is new.
  //
  // The pins show the word formed in the cycle before, so they are read ahead
  // of the taps. A data word formed in the last cycle up then meets the
  // side's own load, and its credit goes with the replay buffer that the load
  // discards.
  always @(negedge clk) begin
    if (enable) begin
      for (int s = 0; s < 2; s++) begin
        if (in_reset[0] || in_reset[1] || blind[s]) continue;
        if (!suspended[s]) begin
          check_direction(s);
        end else if (link_up == 2'b11) begin
          both_up[s]++;
          if (both_up[s] > LOAD_LIMIT)
            stop($sformatf("%s: both sides up %0d cycles after a lost state, and %s never loaded its count",
                           direction_name(s), LOAD_LIMIT,
                           side_name(load_wanted[s][s] ? s : 1 - s)));
        end
      end
      for (int side = 0; side < 2; side++)
      if (tapped[side] && !in_reset[side] && !blind[side]) check_buffer(side);

      for (int side = 0; side < 2; side++) begin
        if (in_reset[side]) continue;
        if (tx_valid[side]) transmit(side, tx_word[side]);
        if (rx_valid[side]) arrive(side, rx_word[side]);
        if (!tapped[side] && rx_valid[side]) receive(side, rx_word[side]);
      end

      for (int side = 0; side < 2; side++) begin
        if (in_reset[side]) begin
          clear_side(side);
          was_up[side] = 0;
          continue;
        end
        if (was_up[side] && !link_up[side]) left_up[side] = cycle;
        was_up[side] = link_up[side];
        if (tapped[side]) begin
          if (flit_sent[side]) send_flit(side, flit_sent_vc[side]);
          if (flit_received[side]) accept_flit(side, flit_received_vc[side]);
          if (credit_received[side]) take_credit(side, credit_received_vc[side]);
          if (credit_returned[side]) begin
            buffer_events[side][credit_returned_vc[side]]--;
            if (!restart[side]) begin
              pending[side][credit_returned_vc[side]]++;
              pending_since[side].push_back(cycle);
              if (pending_since[side].size() > worst_pending[side])
                worst_pending[side] = pending_since[side].size();
            end
          end
          if (mirror_load[side]) load(side);
        end
        if (restart[side]) restarting(side);
        restarted[side] = restart[side];
        if (link_up[side]) up_since_load[side] = 1;
      end
      record();
    end
  end

  final begin
    if (enable)
      $display(
          "SUMMARY credit monitor %s and %s: %0d and %0d cycles checked, %0d and %0d count loads, most flits in flight %0d and %0d, credits in flight %0d and %0d, pending credits %0d and %0d, buffer count off its events in %0d and %0d VC cycles",
          SIDE0, SIDE1, checked[0], checked[1], loads[0], loads[1], worst_flits[0],
          worst_flits[1], worst_credits[0], worst_credits[1], worst_pending[0], worst_pending[1],
          buffer_off[0], buffer_off[1]);
  end

endmodule
