// =============================================================================
// hmk_top_endpoint.sv
// Payload chip model on one link, through hmk_link
// =============================================================================

module hmk_top_endpoint
  import hmk_pkg::*;
  import hmk_top_tb_pkg::*;
#(
    parameter int unsigned PORT = 1,
    parameter int unsigned SLOT = PORT
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       rst_next_n,
    input  logic       rx_valid,
    input  link_word_t rx_word,
    output logic       tx_valid,
    output link_word_t tx_word,
    output logic       link_up
);

  localparam int unsigned SHARED_LIMIT = SHARED_POOL;

  hmk_flit_if rx_flit ();
  hmk_credit_if return_credit ();
  hmk_credit_if rx_credit ();
  hmk_mirror_if mirror ();
  hmk_txq_if tx_flit ();
  hmk_port_ctrl_if ctrl ();
  link_events_t events;

  // ---------------------------------------------------------------------------
  // Link IP
  // ---------------------------------------------------------------------------

  hmk_link link (
      .clk             (clk),
      .rst_n           (rst_n),
      .rst_next_n      (rst_next_n),
      .rx_valid        (rx_valid),
      .rx_word         (rx_word),
      .tx_valid        (tx_valid),
      .tx_word         (tx_word),
      .rx_flit         (rx_flit),
      .return_credit   (return_credit),
      .rx_credit       (rx_credit),
      .mirror          (mirror),
      .tx_flit         (tx_flit),
      .ctrl            (ctrl),
      .heartbeat_period(8'(endpoint_heartbeat_period[SLOT])),
      .hint_tx         ('0),
      .hint_rx         (),
      .events          (events)
  );

  assign link_up = ctrl.link_up;

  // The endpoint gives the link no early warning of its flits
  assign tx_flit.coming = 1'b0;

  // ---------------------------------------------------------------------------
  // Receive buffer and credit return
  // ---------------------------------------------------------------------------

  int unsigned buffered[NUM_VCS];

  // The link counts a credit as its own from the cycle it is offered on
  // return_credit, so the buffer count leaves it out in that cycle, as the
  // router's input buffer does. Counting it in both made every INIT sent
  // while credits drain one too high.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++)
    ctrl.held[v] = HELD_W'(buffered[v] - ((return_credit.valid && return_credit.vc == VC_W'(v)) ? 1 : 0));
  end

  // The tests raise and drop endpoint_restart just after a rising edge, in a
  // race with the flops of the link. The request is taken at the next edge
  // as the next restart and a cycle later as the restart, so the link, this
  // model and the bench monitors agree on the first cycle of the restart.
  bit restart_next_q = 1'b0;
  bit restart_q = 1'b0;

  always @(posedge clk) begin
    restart_next_q <= endpoint_restart[SLOT];
    restart_q      <= restart_next_q;
  end

  assign ctrl.restart            = restart_q;
  assign ctrl.restart_next       = restart_next_q;
  assign ctrl.settle_death       = 1'b0;
  assign ctrl.resolve_write      = 1'b0;
  assign ctrl.resolve_known      = 1'b0;
  assign ctrl.resolve_expected   = '0;
  assign ctrl.resolve_generation = '0;
  assign ctrl.restart_req        = 1'b0;

  function automatic bit buffer_over_rule(input int unsigned count[NUM_VCS]);
    int unsigned excess;
    excess = 0;
    for (int v = 0; v < NUM_VCS; v++) if (count[v] > VC_RESERVED) excess += count[v] - VC_RESERVED;
    return excess > SHARED_LIMIT;
  endfunction

  always @(posedge clk) begin
    int unsigned next  [NUM_VCS];
    int          pick;
    int unsigned start;

    if (!rst_n) begin
      for (int v = 0; v < NUM_VCS; v++) buffered[v] <= 0;
      return_credit.valid <= 1'b0;
      return_credit.vc <= '0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) next[v] = buffered[v];

      // Credit presented in the cycle now ending leaves the buffer count
      if (return_credit.valid) next[return_credit.vc]--;

      // Peer or own state lost: packets open here are closed and counted, as
      // the input buffer of a payload chip does
      if (mirror.load) begin
        for (int v = 0; v < NUM_VCS; v++)
        if (SLOT < NUM_PORTS && scoreboard.open[SLOT][v] && !scoreboard.open_is_response[SLOT][v])
          endpoint_rx_close[SLOT]++;
        scoreboard.close_open(SLOT);
      end

      if (rx_flit.valid) begin
        scoreboard.receive(SLOT, rx_flit.vc, rx_flit.flit);
        next[rx_flit.vc]++;
        if (buffer_over_rule(next))
          fail($sformatf(
               "endpoint %0d: router sent vc %0d beyond the credit rule (%0d %0d %0d %0d)",
               PORT,
               rx_flit.vc,
               next[0],
               next[1],
               next[2],
               next[3]
               ));
      end

      // One credit per cycle, VC0 first, bulk withheld by setting
      pick  = -1;
      start = $urandom % NUM_VCS;
      for (int k = 0; k < NUM_VCS; k++) begin
        int unsigned v;
        v = (k == 0) ? 0 : 1 + ((start + k) % (NUM_VCS - 1));
        if (pick >= 0 || next[v] == 0 || credit_freeze[SLOT][v]) continue;
        if (credit_hold_percent[SLOT][v] != 0 && ($urandom % 100) < credit_hold_percent[SLOT][v])
          continue;
        pick = v;
      end
      return_credit.valid <= (pick >= 0);
      return_credit.vc <= (pick >= 0) ? VC_W'(pick) : '0;
      for (int v = 0; v < NUM_VCS; v++) buffered[v] <= next[v];
    end
  end

  // ---------------------------------------------------------------------------
  // Transmit with the credit rule
  // ---------------------------------------------------------------------------

  int            count       [NUM_VCS];
  hmk_top_packet current     [NUM_VCS];
  int unsigned   index       [NUM_VCS];
  int unsigned   round_robin;

  function automatic bit may_send(input int unsigned vc);
    int excess;
    if (count[vc] < VC_RESERVED) return 1'b1;
    excess = 0;
    for (int v = 0; v < NUM_VCS; v++) if (count[v] > VC_RESERVED) excess += count[v] - VC_RESERVED;
    return excess < SHARED_LIMIT;
  endfunction

  // A held VC offers no new flit, also in the middle of a packet
  function automatic bit has_flit(input int unsigned vc);
    if (endpoint_hold[SLOT][vc]) return 1'b0;
    return current[vc] != null || tx_queue[SLOT][vc].size() != 0;
  endfunction

  always @(posedge clk) begin
    int pick;

    if (!rst_n) begin
      tx_flit.valid <= 1'b0;
      tx_flit.vc <= '0;
      tx_flit.flit <= '0;
      round_robin <= 0;
      for (int v = 0; v < NUM_VCS; v++) begin
        count[v]   = 0;
        current[v] = null;
        index[v]   = 0;
      end
    end else begin
      // Credits back from the router
      if (rx_credit.valid) begin
        if (count[rx_credit.vc] <= 0)
          fail($sformatf(
               "endpoint %0d: credit for vc %0d with nothing outstanding", PORT, rx_credit.vc));
        else count[rx_credit.vc]--;
      end

      // Flit taken by the link
      if (tx_flit.valid && tx_flit.ready) begin
        int unsigned v;
        v = tx_flit.vc;
        count[v]++;
        index[v]++;
        if (index[v] >= current[v].length()) begin
          current[v] = null;
          index[v]   = 0;
        end
      end

      // Peer lost state: restart the mirror and drop the rest of open packets
      if (mirror.load) begin
        if (tx_flit.valid && tx_flit.ready)
          fail($sformatf("endpoint %0d: flit taken in the cycle of a mirror load", PORT));
        for (int v = 0; v < NUM_VCS; v++) begin
          count[v] = mirror.count[v];
          if (count[v] > VC_RESERVED + SHARED_LIMIT)
            fail($sformatf("endpoint %0d: mirror load vc %0d with %0d", PORT, v, count[v]));
          if (current[v] != null && index[v] != 0) begin
            current[v].at_risk = 1;
            if (SLOT < NUM_PORTS) endpoint_tx_cut[SLOT]++;
            current[v] = null;
            index[v]   = 0;
          end
        end
      end

      // Offer the next flit: hold an offer until taken, unless a load withdrew it
      if (!(tx_flit.valid && !tx_flit.ready && !mirror.load && current[tx_flit.vc] != null)) begin
        pick = -1;
        if (has_flit(VC_CONTROL) && may_send(VC_CONTROL)) pick = VC_CONTROL;
        for (int k = 0; k < NUM_VCS - 1 && pick < 0; k++) begin
          int unsigned v;
          v = 1 + ((round_robin + k) % (NUM_VCS - 1));
          if (has_flit(v) && may_send(v)) pick = v;
        end
        if (pick >= 0) begin
          if (current[pick] == null) begin
            current[pick] = tx_queue[SLOT][pick].pop_front();
            index[pick]   = 0;
          end
          tx_flit.valid <= 1'b1;
          tx_flit.vc <= VC_W'(pick);
          tx_flit.flit.data <= current[pick].data[index[pick]];
          tx_flit.flit.kind <= current[pick].kind_of(index[pick]);
          if (pick != VC_CONTROL) round_robin <= (round_robin + 1) % (NUM_VCS - 1);
        end else begin
          tx_flit.valid <= 1'b0;
        end
      end

      for (int v = 0; v < NUM_VCS; v++)
      if (count[v] < 0 || count[v] > VC_RESERVED + SHARED_LIMIT)
        fail($sformatf("endpoint %0d: credit count vc %0d out of range (%0d)", PORT, v, count[v]));
    end
  end

  // ---------------------------------------------------------------------------
  // Link events
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (SLOT < NUM_PORTS && rst_n && events.replay_truncated) endpoint_replay_truncated[SLOT]++;
    if (SLOT < NUM_PORTS && rst_n && events.replay_unresolved) endpoint_replay_unresolved[SLOT]++;
  end

  // ---------------------------------------------------------------------------
  // State seen by the tests
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    bit quiet;
    quiet = !tx_flit.valid;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (current[v] != null || tx_queue[SLOT][v].size() != 0) quiet = 1'b0;
      endpoint_count[SLOT][v] = count[v];
      endpoint_buffered[SLOT][v] = buffered[v];
    end
    endpoint_idle[SLOT] = quiet;
    endpoint_up[SLOT]   = ctrl.link_up;
  end

endmodule
