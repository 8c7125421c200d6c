// =============================================================================
// tb_inbuf_bench.sv
// Input buffer unit testbench with reference queues
// =============================================================================

module tb_inbuf_bench
  import hmk_pkg::*;
#(
    parameter int unsigned SLOTS    = INBUF_SLOTS,
    parameter int unsigned RESERVED = VC_RESERVED,
    parameter int unsigned SHARED   = SHARED_POOL
);

  localparam int unsigned ADDR_W = $clog2(SLOTS);
  localparam int unsigned LIMIT = RESERVED + SHARED;
  localparam int MARK_PID = -1;

  typedef enum int {
    RX_IDLE,
    RX_OPEN,
    RX_DROP,
    RX_FLUSHED
  } rx_e;

  typedef enum int {
    EV_CORRECTED,
    EV_HEAD_DISCARD,
    EV_BODY_ERROR,
    EV_FLUSH,
    EV_VIOLATION,
    EV_PROTOCOL,
    EV_LINK_CLOSE,
    EV_TRUNCATION,
    EV_FLIT_IN,
    EV_PACKET_IN,
    EV_COUNT
  } event_e;

  typedef struct {
    flit_t flit;
    int    pid;
    int    position;
  } item_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and device
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  hmk_flit_if in_if ();
  hmk_credit_if credit_if ();
  hmk_front_if front_if ();
  hmk_port_ctrl_if ctrl_if ();
  hmk_timeout_if timeout_if ();
  inbuf_events_t events;

  hmk_inbuf #(
      .SLOTS   (SLOTS),
      .RESERVED(RESERVED),
      .SHARED  (SHARED)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .in     (in_if),
      .credit (credit_if),
      .front  (front_if),
      .ctrl   (ctrl_if),
      .timeout(timeout_if),
      .events (events)
  );

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------

  string       test_name = "inbuf_random";
  string       first_error = "";
  int          errors = 0;
  int unsigned seed = 1;
  longint      cycle = 0;
  longint      watchdog = 200000;

  task automatic fail(input string message);
    errors++;
    if (first_error == "") begin
      first_error = message;
    end
    $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  item_t  queue_model  [ NUM_VCS] [$];
  int     charged      [ NUM_VCS];
  rx_e    rx_state     [ NUM_VCS];
  int     rx_pid       [ NUM_VCS];
  int     out_index    [ NUM_VCS];
  int     expected     [EV_COUNT];
  int     observed     [EV_COUNT];
  int     aborts       [ NUM_VCS];
  longint last_forward [ NUM_VCS];
  int     expect_aborts[ NUM_VCS];
  int     slot_of      [int];
  longint popped = 0;

  function automatic int flit_pid(flit_t flit);
    return int'(flit.data[55:40]);
  endfunction

  function automatic int flit_position(flit_t flit);
    return int'(flit.data[39:32]);
  endfunction

  function automatic int flit_key(flit_t flit);
    return flit_pid(flit) * 64 + flit_position(flit);
  endfunction

  function automatic bit is_end(kind_e kind);
    return kind == KIND_TAIL || kind == KIND_SINGLE || kind == KIND_ERROR;
  endfunction

  function automatic item_t mark_item(int pid);
    item_t item;
    item.flit     = '{data: '0, kind: KIND_ERROR};
    item.pid      = pid;
    item.position = -1;
    return item;
  endfunction

  function automatic bit credit_rule(int v);
    int shared_used = 0;
    for (int u = 0; u < NUM_VCS; u++) begin
      if (charged[u] > RESERVED) begin
        shared_used += charged[u] - RESERVED;
      end
    end
    return (charged[v] < RESERVED) || (shared_used < SHARED);
  endfunction

  // Arrival rules, credit first and then packet framing
  function automatic void model_arrive(int v, flit_t flit);
    bit    room;
    bit    start;
    bit    body_or_end;
    bit    want;
    bit    cut;
    item_t item;
    room        = credit_rule(v);
    start       = flit.kind == KIND_HEAD || flit.kind == KIND_SINGLE;
    body_or_end = flit.kind == KIND_BODY || flit.kind == KIND_TAIL || flit.kind == KIND_ERROR;
    want        = 1'b0;
    cut         = 1'b0;
    unique case (rx_state[v])
      RX_OPEN: begin
        if (start) begin
          expected[EV_PROTOCOL]++;
          cut  = 1'b1;
          want = 1'b1;
        end else if (body_or_end) begin
          want = 1'b1;
          cut  = !room;
        end else begin
          expected[EV_PROTOCOL]++;
        end
      end
      RX_DROP, RX_FLUSHED: begin
        if (start) begin
          if (rx_state[v] == RX_DROP) begin
            expected[EV_PROTOCOL]++;
          end
          want = 1'b1;
        end else if (!body_or_end) begin
          expected[EV_PROTOCOL]++;
        end
      end
      default: begin
        if (start) begin
          want = 1'b1;
        end else begin
          expected[EV_PROTOCOL]++;
        end
      end
    endcase
    if (cut) begin
      queue_model[v].push_back(mark_item(rx_pid[v]));
    end
    if (room) begin
      charged[v]++;
      expected[EV_FLIT_IN]++;
    end else begin
      expected[EV_VIOLATION]++;
    end
    if (want && room) begin
      item.flit     = flit;
      item.pid      = flit_pid(flit);
      item.position = flit_position(flit);
      queue_model[v].push_back(item);
      if (start) begin
        expected[EV_PACKET_IN]++;
      end
    end
    if (want) begin
      if (flit.kind == KIND_HEAD) begin
        rx_state[v] = room ? RX_OPEN : RX_DROP;
        rx_pid[v]   = flit_pid(flit);
      end else if (is_end(flit.kind)) begin
        rx_state[v] = RX_IDLE;
      end else if (!room) begin
        rx_state[v] = RX_DROP;
      end
    end else if ((rx_state[v] == RX_DROP || rx_state[v] == RX_FLUSHED) && body_or_end
        && flit.kind != KIND_BODY) begin
      rx_state[v] = RX_IDLE;
    end
  endfunction

  // Removes the front packet and returns 1 when its end was still to arrive
  function automatic bit model_remove_front(int v);
    while (queue_model[v].size() > 0) begin
      item_t item;
      item = queue_model[v].pop_front();
      if (is_end(item.flit.kind)) begin
        return 1'b0;
      end
    end
    if (rx_state[v] == RX_OPEN) begin
      rx_state[v] = RX_DROP;
    end
    return 1'b1;
  endfunction

  function automatic void model_discard(int v);
    void'(model_remove_front(v));
  endfunction

  function automatic void model_truncate(int v);
    if (out_index[v] != 0 && queue_model[v].size() > 0
        && queue_model[v][0].flit.kind == KIND_ERROR) begin
      return;
    end
    if (out_index[v] != 0) begin
      void'(model_remove_front(v));
      queue_model[v].push_front(mark_item(MARK_PID));
      expected[EV_TRUNCATION]++;
    end else if (queue_model[v].size() > 0) begin
      void'(model_remove_front(v));
      expect_aborts[v]++;
      expected[EV_TRUNCATION]++;
    end
  endfunction

  // Every packet removed whose head had not left counts as flushed. A
  // packet whose head had left is closed with an error end mark and counted
  // as a link close, unless an earlier error end mark already closed it.
  function automatic void model_clear(bit restart);
    for (int v = 0; v < NUM_VCS; v++) begin
      int packets;
      bit head_left;
      bit closed;
      head_left = out_index[v] != 0;
      closed = queue_model[v].size() > 0 && queue_model[v][0].position < 0;
      packets = (rx_state[v] == RX_OPEN) ? 1 : 0;
      foreach (queue_model[v][i]) begin
        if (is_end(queue_model[v][i].flit.kind)) begin
          packets++;
        end
      end
      if (head_left) begin
        packets--;
        if (!closed) begin
          expected[EV_LINK_CLOSE]++;
        end
      end
      expected[EV_FLUSH] += packets;
      if (!head_left && queue_model[v].size() > 0) begin
        expect_aborts[v]++;
      end
      queue_model[v].delete();
      if (head_left) begin
        queue_model[v].push_back(mark_item(MARK_PID));
      end
      if (rx_state[v] == RX_OPEN) begin
        rx_state[v] = RX_FLUSHED;
      end
      if (restart) begin
        charged[v] = 0;
      end
    end
  endfunction

  function automatic void model_link_down();
    for (int v = 0; v < NUM_VCS; v++) begin
      if (rx_state[v] == RX_OPEN) begin
        queue_model[v].push_back(mark_item(rx_pid[v]));
        rx_state[v] = RX_IDLE;
        expected[EV_LINK_CLOSE]++;
      end
    end
  endfunction

  function automatic int find_item(int v, int key);
    foreach (queue_model[v][i]) begin
      if (queue_model[v][i].position >= 0 && flit_key(queue_model[v][i].flit) == key) begin
        return i;
      end
    end
    return -1;
  endfunction

  // A double error in a head loses its packet, and a later flit with one
  // becomes the error end mark of its packet
  function automatic void model_double_error(int v, int at);
    int pid;
    pid = queue_model[v][at].pid;
    if (queue_model[v][at].position == 0) begin
      int last;
      last = at;
      while (last < queue_model[v].size() && !is_end(
          queue_model[v][last].flit.kind
      )) begin
        last++;
      end
      if (last == queue_model[v].size()) begin
        last--;
        if (rx_state[v] == RX_OPEN) begin
          rx_state[v] = RX_DROP;
        end
      end
      for (int i = last; i >= at; i--) begin
        queue_model[v].delete(i);
      end
      expected[EV_HEAD_DISCARD]++;
      expect_aborts[v]++;
    end else begin
      int last;
      last = at;
      while (last < queue_model[v].size() && !is_end(
          queue_model[v][last].flit.kind
      )) begin
        last++;
      end
      if (last == queue_model[v].size()) begin
        last--;
        if (rx_state[v] == RX_OPEN) begin
          rx_state[v] = RX_DROP;
        end
      end
      for (int i = last; i > at; i--) begin
        queue_model[v].delete(i);
      end
      queue_model[v][at] = mark_item(pid);
      expected[EV_BODY_ERROR]++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus controls
  // ---------------------------------------------------------------------------

  int                  send_rate = 70;
  int                  pop_rate = 70;
  bit                  send_enable = 1'b0;
  bit                  pop_enable = 1'b0;
  bit                  pipelined_pop = 1'b0;
  logic  [NUM_VCS-1:0] granted_mask = '0;
  logic  [NUM_VCS-1:0] send_mask = '1;
  logic  [NUM_VCS-1:0] pop_mask = '1;
  int                  pop_hold = 0;
  int                  min_length = 1;
  int                  max_length = 32;
  int                  discard_rate = 0;
  int                  next_pid = 1;
  int                  tx_length            [NUM_VCS];
  int                  tx_position          [NUM_VCS];
  int                  tx_pid               [NUM_VCS];

  bit                  direct_valid = 1'b0;
  bit                  direct_pop = 1'b0;
  int                  direct_pop_vc;
  bit                  direct_discard = 1'b0;
  int                  direct_discard_vc;
  int                  flushes = 0;
  int                  direct_vc;
  flit_t               direct_flit;
  logic  [NUM_VCS-1:0] truncate_now = '0;
  logic  [NUM_VCS-1:0] truncate_apply = '0;
  bit                  link_up = 1'b1;
  bit                  restart = 1'b0;
  bit                  auto_restart = 1'b0;
  int                  restart_wait = 0;
  bit                  restart_before = 1'b0;

  // Pipelined switch view of the previous cycle
  logic  [NUM_VCS-1:0] last_valid = '0;
  logic  [NUM_VCS-1:0] last_next_valid = '0;
  bit                  last_pop = 1'b0;
  int                  last_pop_vc = 0;

  function automatic flit_t make_flit(int v, int pid, int position, int length);
    flit_t flit;
    flit.data = {8'(v), 16'(pid), 8'(position), 32'($urandom)};
    if (length == 1) begin
      flit.kind = KIND_SINGLE;
    end else if (position == 0) begin
      flit.kind = KIND_HEAD;
    end else if (position == length - 1) begin
      flit.kind = KIND_TAIL;
    end else begin
      flit.kind = KIND_BODY;
    end
    return flit;
  endfunction

  function automatic void abandon_packets();
    for (int v = 0; v < NUM_VCS; v++) begin
      tx_length[v] = 0;
    end
  endfunction

  // Next flit of the sender's packet on a VC
  function automatic flit_t next_flit(int v);
    flit_t flit;
    if (tx_length[v] == 0) begin
      tx_length[v]   = $urandom_range(max_length, min_length);
      tx_position[v] = 0;
      tx_pid[v]      = next_pid;
      next_pid       = (next_pid % 60000) + 1;
    end
    flit = make_flit(v, tx_pid[v], tx_position[v], tx_length[v]);
    tx_position[v]++;
    if (tx_position[v] == tx_length[v]) begin
      tx_length[v] = 0;
    end
    return flit;
  endfunction

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------

  // The tests set the next restart, which the buffer sees a cycle later as
  // from the fault unit. Nothing is sent before that restart has ended. A
  // restart request enters the next restart at once, as in the fault unit.
  assign ctrl_if.restart_next = restart || (auto_restart && ctrl_if.restart_req);

  always @(negedge clk) begin
    logic [NUM_VCS-1:0] allowed;
    logic [NUM_VCS-1:0] poppable;
    int                 count;
    int                 pick;
    int                 discard_vc;
    logic [NUM_VCS-1:0] front_seen;

    in_if.valid          = 1'b0;
    in_if.vc             = '0;
    in_if.flit           = '0;
    front_if.pop         = 1'b0;
    front_if.pop_vc      = '0;
    front_if.granted     = granted_mask;
    front_if.discard     = 1'b0;
    front_if.discard_vc  = '0;
    timeout_if.truncate  = truncate_now;
    timeout_if.hold      = '0;
    truncate_now         = '0;
    ctrl_if.link_up      = link_up;
    ctrl_if.link_dead    = 1'b0;
    ctrl_if.link_retrain = 1'b0;
    discard_vc           = -1;

    // The switch model sees no front in the first cycle after a restart.
    // The random sequences of the tests depend on it, and inbuf_ecc_double
    // finds its upset places only with it.
    front_seen = restart_before ? '0 : front_if.valid;
    restart_before = ctrl_if.restart;

    if (rst_n && !restart && !ctrl_if.restart) begin

      // Sender
      if (direct_valid) begin
        in_if.valid  = 1'b1;
        in_if.vc     = VC_W'(direct_vc);
        in_if.flit   = direct_flit;
        direct_valid = 1'b0;
      end else if (send_enable && link_up && ($urandom_range(99) < send_rate)) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          allowed[v] = send_mask[v] && credit_rule(v);
        end
        count = $countones(allowed);
        if (count > 0) begin
          pick = $urandom_range(count - 1);
          for (int v = 0; v < NUM_VCS; v++) begin
            if (allowed[v]) begin
              if (pick == 0) begin
                in_if.valid = 1'b1;
                in_if.vc    = VC_W'(v);
                in_if.flit  = next_flit(v);
              end
              pick--;
            end
          end
        end
      end

      // Route discards a head at the front
      if (discard_rate > 0 && ($urandom_range(99) < discard_rate)) begin
        pick = $urandom_range(NUM_VCS - 1);
        if (front_seen[pick] && front_if.index[pick] == '0) begin
          front_if.discard    = 1'b1;
          front_if.discard_vc = VC_W'(pick);
          discard_vc          = pick;
        end
      end
      if (direct_discard) begin
        front_if.discard    = 1'b1;
        front_if.discard_vc = VC_W'(direct_discard_vc);
        discard_vc          = direct_discard_vc;
        direct_discard      = 1'b0;
      end

      // Switch
      if (direct_pop) begin
        front_if.pop    = 1'b1;
        front_if.pop_vc = VC_W'(direct_pop_vc);
        direct_pop      = 1'b0;
      end else if (pop_hold > 0) begin
        pop_hold--;
      end else if (pop_enable && pipelined_pop) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (pop_mask[v] && !front_if.pop) begin
            if ((last_pop && last_pop_vc == v) ? last_next_valid[v] : last_valid[v]) begin
              if (front_seen[v]) begin
                front_if.pop    = 1'b1;
                front_if.pop_vc = VC_W'(v);
              end else if (!dut.port_q.flush && !ctrl_if.restart) begin
                fail($sformatf("VC %0d promised a flit that is not at the front", v));
              end
            end
          end
        end
      end else if (pop_enable && ($urandom_range(99) < pop_rate)) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          poppable[v] = front_seen[v] && pop_mask[v] && (v != discard_vc);
        end
        count = $countones(poppable);
        if (count > 0) begin
          pick = $urandom_range(count - 1);
          for (int v = 0; v < NUM_VCS; v++) begin
            if (poppable[v]) begin
              if (pick == 0) begin
                front_if.pop    = 1'b1;
                front_if.pop_vc = VC_W'(v);
              end
              pick--;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------

  bit link_up_seen = 1'b1;
  bit restart_seen = 1'b0;

  always @(posedge clk) begin
    ctrl_if.restart <= ctrl_if.restart_next;
    if (rst_n) begin
      cycle++;
      if (cycle > watchdog) begin
        fail("watchdog expired");
        finish_test();
      end

      // Credits on the wire
      if (credit_if.valid) begin
        int v;
        v = int'(credit_if.vc);
        if (charged[v] == 0) begin
          fail($sformatf("credit on VC %0d with nothing charged", v));
        end else begin
          charged[v]--;
        end
      end

      // Held counts seen by the link
      for (int v = 0; v < NUM_VCS; v++) begin
        if (!ctrl_if.restart && !restart_seen && int'(ctrl_if.held[v]) != charged[v]) begin
          fail($sformatf("VC %0d held %0d, expected %0d", v, ctrl_if.held[v], charged[v]));
        end
      end

      // Port clears act before this cycle's arrival
      if (dut.port_q.flush) begin
        flushes++;
        model_clear(1'b0);
      end
      if (ctrl_if.restart && !restart_seen) begin
        model_clear(1'b1);
      end
      restart_seen = ctrl_if.restart;
      if (!ctrl_if.link_up && link_up_seen) begin
        model_link_down();
      end
      link_up_seen = ctrl_if.link_up;

      // Front contents
      for (int v = 0; v < NUM_VCS; v++) begin
        if (front_if.valid[v]) begin
          if (queue_model[v].size() == 0) begin
            fail($sformatf("VC %0d front valid with nothing expected", v));
          end else if (front_if.word[v].flit != queue_model[v][0].flit) begin
            fail($sformatf(
                 "VC %0d front %h kind %0d, expected %h kind %0d",
                 v,
                 front_if.word[v].flit.data,
                 front_if.word[v].flit.kind,
                 queue_model[v][0].flit.data,
                 queue_model[v][0].flit.kind
                 ));
          end
          if (int'(front_if.index[v]) != out_index[v]) begin
            fail($sformatf("VC %0d index %0d, expected %0d", v, front_if.index[v], out_index[v]));
          end
        end
        if (front_if.abort[v]) begin
          aborts[v]++;
        end
        if (timeout_if.forward[v]) begin
          last_forward[v] = cycle;
        end
      end

      // Pop
      if (front_if.pop) begin
        int v;
        v = int'(front_if.pop_vc);
        if (!front_if.valid[v] || queue_model[v].size() == 0) begin
          fail($sformatf("pop of VC %0d without a valid front", v));
        end else begin
          item_t item;
          item = queue_model[v].pop_front();
          out_index[v] = is_end(item.flit.kind) ? 0 : out_index[v] + 1;
          popped++;
        end
      end

      // A truncation acts on the packet queued before this cycle's arrival
      for (int v = 0; v < NUM_VCS; v++) begin
        if (truncate_apply[v] && out_index[v] == 0 && queue_model[v].size() == 0) begin
          truncate_apply[v] = 1'b0;
        end
      end

      // Arrival
      if (in_if.valid && !ctrl_if.restart) begin
        model_arrive(int'(in_if.vc), in_if.flit);
        if (dut.to_ram[in_if.vc]) begin
          slot_of[flit_key(in_if.flit)] = int'(dut.alloc_slot);
        end
      end

      // Route discard and timeout truncation after this cycle's arrival
      if (front_if.discard) begin
        model_discard(int'(front_if.discard_vc));
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        if (truncate_apply[v]) begin
          model_truncate(v);
        end
      end
      truncate_apply = timeout_if.truncate;

      // Events
      if (events.ecc_corrected) observed[EV_CORRECTED]++;
      if (events.head_discard) observed[EV_HEAD_DISCARD]++;
      if (events.body_error) observed[EV_BODY_ERROR]++;
      if (events.flush) observed[EV_FLUSH]++;
      if (events.credit_violation) observed[EV_VIOLATION]++;
      if (events.protocol_error) observed[EV_PROTOCOL]++;
      if (events.link_close) observed[EV_LINK_CLOSE]++;
      if (events.truncation) observed[EV_TRUNCATION]++;
      if (events.flit_in) observed[EV_FLIT_IN]++;
      if (events.packet_in) observed[EV_PACKET_IN]++;

      // A restart request is answered like the fault unit would
      // The request itself is the next restart, so the restart seen by the
      // buffer lasts a cycle longer than the flag here. The flag moves after
      // the edge, because the buffer samples the next restart at this edge.
      if (auto_restart) begin
        if (restart_wait > 0) begin
          restart_wait--;
          if (restart_wait == 0) begin
            restart <= 1'b0;
          end
        end else if (ctrl_if.restart_req && !restart) begin
          restart      <= 1'b1;
          restart_wait = 7;
          abandon_packets();
        end
      end

      last_valid      = front_if.valid;
      last_next_valid = front_if.next_valid;
      last_pop        = front_if.pop;
      last_pop_vc     = int'(front_if.pop_vc);
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // Controls change just after a rising edge, so the driver reads them at
  // the next falling edge
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) step();
  endtask

  task automatic send_direct(input int v, input flit_t flit);
    direct_valid = 1'b1;
    direct_vc    = v;
    direct_flit  = flit;
    step();
    while (direct_valid) step();
  endtask

  // Sends a whole packet, or its first flits only
  task automatic send_packet(input int v, input int pid, input int length, input int count);
    for (int position = 0; position < count; position++) begin
      send_direct(v, make_flit(v, pid, position, length));
    end
  endtask

  task automatic pop_front(input int v);
    int waited = 0;
    while (!front_if.valid[v] && waited < 20) begin
      step();
      waited++;
    end
    require(front_if.valid[v], $sformatf("VC %0d has nothing at the front to pop", v));
    direct_pop    = 1'b1;
    direct_pop_vc = v;
    step();
  endtask

  function automatic int total_queued();
    int n = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      n += queue_model[v].size();
    end
    return n;
  endfunction

  function automatic int total_charged();
    int n = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      n += charged[v];
    end
    return n;
  endfunction

  // Stop sending, pop everything and wait for every credit
  task automatic drain(input int limit);
    int waited = 0;
    send_enable   = 1'b0;
    discard_rate  = 0;
    pop_enable    = 1'b1;
    pipelined_pop = 1'b0;
    pop_rate      = 100;
    pop_mask      = '1;
    while ((total_queued() > 0 || total_charged() > 0 || restart || ctrl_if.restart
        || (dut.flush_request != '0))
        && waited < limit) begin
      step();
      waited++;
    end
    wait_cycles(8);
    for (int v = 0; v < NUM_VCS; v++) begin
      if (queue_model[v].size() != 0) begin
        fail($sformatf("VC %0d still expects %0d flits after drain", v, queue_model[v].size()));
      end
      if (charged[v] != 0) begin
        fail($sformatf("VC %0d still owes %0d credits after drain", v, charged[v]));
      end
      if (front_if.valid[v]) begin
        fail($sformatf("VC %0d front valid after drain", v));
      end
    end
  endtask

  function automatic string event_name(event_e e);
    case (e)
      EV_CORRECTED:    return "ecc_corrected";
      EV_HEAD_DISCARD: return "head_discard";
      EV_BODY_ERROR:   return "body_error";
      EV_FLUSH:        return "flush";
      EV_VIOLATION:    return "credit_violation";
      EV_PROTOCOL:     return "protocol_error";
      EV_LINK_CLOSE:   return "link_close";
      EV_TRUNCATION:   return "truncation";
      EV_FLIT_IN:      return "flit_in";
      default:         return "packet_in";
    endcase
  endfunction

  task automatic check_events(input bit with_arrivals);
    for (int e = 0; e < int'(EV_COUNT); e++) begin
      if (!with_arrivals && (e == int'(EV_FLIT_IN) || e == int'(EV_PACKET_IN))) begin
        continue;
      end
      if (expected[e] != observed[e]) begin
        fail($sformatf(
             "%s counted %0d, expected %0d", event_name(event_e'(e)), observed[e], expected[e]));
      end
    end
  endtask

  task automatic check_aborts();
    for (int v = 0; v < NUM_VCS; v++) begin
      if (aborts[v] != expect_aborts[v]) begin
        fail($sformatf("VC %0d aborted %0d times, expected %0d", v, aborts[v], expect_aborts[v]));
      end
    end
  endtask

  task automatic require(input bit condition, input string message);
    if (!condition) begin
      fail(message);
    end
  endtask

  task automatic finish_test();
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s", test_name, first_error);
      $fatal(1, "test failed");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Fault injection
  // ---------------------------------------------------------------------------

  function automatic logic [127:0] flip_mask(int width, bit two);
    logic [127:0] mask;
    int           first;
    int           second;
    mask = '0;
    first = $urandom_range(width - 1);
    mask[first] = 1'b1;
    if (two) begin
      do begin
        second = $urandom_range(width - 1);
      end while (second == first);
      mask[second] = 1'b1;
    end
    return mask;
  endfunction

  // A queued flit that is still in RAM, whose packet has fully arrived. The
  // choice can ask for a head (want 1) or a later flit (want 0).
  function automatic bit wanted(int want, int position);
    return want < 0 || (want == 1 && position == 0) || (want == 0 && position > 0);
  endfunction

  function automatic int pick_ram_item(int v, int from, int want);
    for (int i = from; i < queue_model[v].size(); i++) begin
      item_t item;
      item = queue_model[v][i];
      if (item.position >= 0 && slot_of.exists(
              flit_key(item.flit)
          ) && wanted(
              want, item.position
          )) begin
        for (int j = i; j < queue_model[v].size(); j++) begin
          if (is_end(queue_model[v][j].flit.kind)) begin
            return i;
          end
        end
      end
    end
    return -1;
  endfunction

  localparam int unsigned WORD_W = $bits(flit_word_t);
  localparam int unsigned NEXT_WORD_W = ADDR_W + 2 + secded_check_w(ADDR_W + 2);
  localparam int unsigned FREE_WORD_W = ADDR_W + secded_check_w(ADDR_W);

  // Data RAM flit, corrected or handled when it reaches staging
  task automatic inject_data(input int v, input bit two, input int want, output bit done);
    int at;
    int slot;
    logic [WORD_W-1:0] mask;
    done = 1'b0;
    at   = pick_ram_item(v, 4, want);
    if (at < 0) return;
    slot = slot_of[flit_key(queue_model[v][at].flit)];
    mask = WORD_W'(flip_mask(WORD_W, two));
    dut.u_data_ram.g_array.mem[slot] = dut.u_data_ram.g_array.mem[slot] ^ mask;
    if (two) begin
      model_double_error(v, at);
    end else begin
      expected[EV_CORRECTED]++;
    end
    done = 1'b1;
  endtask

  // Next pointer of a RAM flit whose successor is also in RAM
  task automatic inject_next(input int v, input bit two, output bit done);
    int at;
    int slot;
    logic [NEXT_WORD_W-1:0] mask;
    done = 1'b0;
    at   = pick_ram_item(v, 4, -1);
    if (at < 0 || at + 1 >= queue_model[v].size()) return;
    if (queue_model[v][at+1].position < 0 || !slot_of.exists(flit_key(queue_model[v][at+1].flit)))
      return;
    slot = slot_of[flit_key(queue_model[v][at].flit)];
    mask = NEXT_WORD_W'(flip_mask(NEXT_WORD_W, two));
    dut.u_next_ram.g_array.mem[slot] = dut.u_next_ram.g_array.mem[slot] ^ mask;
    if (!two) begin
      expected[EV_CORRECTED]++;
    end
    done = 1'b1;
  endtask

  // Next free-list entry to be read
  task automatic inject_free(input bit two, output bit done);
    int slot;
    logic [FREE_WORD_W-1:0] mask;
    done = 1'b0;
    if (dut.u_alloc.state_q.write_pointer - dut.u_alloc.state_q.read_pointer < 2) return;
    if (dut.u_alloc.state_q.reading) return;
    slot = int'(dut.u_alloc.state_q.read_pointer[ADDR_W-1:0]);
    mask = FREE_WORD_W'(flip_mask(FREE_WORD_W, two));
    dut.u_alloc.u_free_ram.g_array.mem[slot] = dut.u_alloc.u_free_ram.g_array.mem[slot] ^ mask;
    if (!two) begin
      expected[EV_CORRECTED]++;
    end
    done = 1'b1;
  endtask

  localparam int STAGING_DEPTH = 4;

  int stage_hits[STAGING_DEPTH];

  // A staging register that holds a flit with a zero syndrome
  function automatic bit staged_clean(int v, int stage);
    unique case (v)
      0:
      return dut.g_vc[0].u_vc.state_q.stage_valid[stage] && !dut.g_vc[0].u_vc.stage_single[stage]
          && !dut.g_vc[0].u_vc.stage_double[stage];
      1:
      return dut.g_vc[1].u_vc.state_q.stage_valid[stage] && !dut.g_vc[1].u_vc.stage_single[stage]
          && !dut.g_vc[1].u_vc.stage_double[stage];
      2:
      return dut.g_vc[2].u_vc.state_q.stage_valid[stage] && !dut.g_vc[2].u_vc.stage_single[stage]
          && !dut.g_vc[2].u_vc.stage_double[stage];
      default:
      return dut.g_vc[3].u_vc.state_q.stage_valid[stage] && !dut.g_vc[3].u_vc.stage_single[stage]
          && !dut.g_vc[3].u_vc.stage_double[stage];
    endcase
  endfunction

  // One staging register of a VC, with pops held around it
  task automatic inject_stage(input int v, input int stage, input bit two, input int want,
                              output bit done);
    logic       [WORD_W-1:0] mask;
    flit_word_t              word;
    done = 1'b0;
    if (!front_if.valid[v] || queue_model[v].size() <= stage) return;
    if (stage > 0 && !(front_if.next_valid[v] && staged_clean(v, stage))) return;
    if (queue_model[v][stage].position < 0 || !wanted(want, queue_model[v][stage].position)) return;
    mask = WORD_W'(flip_mask(WORD_W, two));
    unique case (v)
      0: begin
        word = dut.g_vc[0].u_vc.stage_q[stage];
        dut.g_vc[0].u_vc.stage_q[stage] = word ^ mask;
      end
      1: begin
        word = dut.g_vc[1].u_vc.stage_q[stage];
        dut.g_vc[1].u_vc.stage_q[stage] = word ^ mask;
      end
      2: begin
        word = dut.g_vc[2].u_vc.stage_q[stage];
        dut.g_vc[2].u_vc.stage_q[stage] = word ^ mask;
      end
      default: begin
        word = dut.g_vc[3].u_vc.stage_q[stage];
        dut.g_vc[3].u_vc.stage_q[stage] = word ^ mask;
      end
    endcase
    if (two) begin
      model_double_error(v, stage);
    end else begin
      expected[EV_CORRECTED]++;
    end
    stage_hits[stage]++;
    done = 1'b1;
  endtask

  // One copy of one voted register, one or two bits of it
  task automatic inject_vote(input int which, input bit two);
    int width;
    int first;
    int second;
    unique case (which)
      0: width = $bits(dut.u_port.copy_q[0]);
      1: width = $bits(dut.u_alloc.u_state.copy_q[0]);
      default: width = $bits(dut.g_vc[0].u_vc.u_state.copy_q[0]);
    endcase
    first  = $urandom_range(width - 1);
    second = first;
    if (two) begin
      do begin
        second = $urandom_range(width - 1);
      end while (second == first);
    end
    unique case (which)
      0: begin
        dut.u_port.copy_q[0][first]  = !dut.u_port.copy_q[0][first];
        dut.u_port.copy_q[0][second] = two ^ dut.u_port.copy_q[0][second];
      end
      1: begin
        dut.u_alloc.u_state.copy_q[0][first]  = !dut.u_alloc.u_state.copy_q[0][first];
        dut.u_alloc.u_state.copy_q[0][second] = two ^ dut.u_alloc.u_state.copy_q[0][second];
      end
      2: begin
        dut.g_vc[0].u_vc.u_state.copy_q[0][first] = !dut.g_vc[0].u_vc.u_state.copy_q[0][first];
        dut.g_vc[0].u_vc.u_state.copy_q[0][second] = two ^ dut.g_vc[0].u_vc.u_state.copy_q[0][second];
      end
      3: begin
        dut.g_vc[1].u_vc.u_state.copy_q[0][first] = !dut.g_vc[1].u_vc.u_state.copy_q[0][first];
        dut.g_vc[1].u_vc.u_state.copy_q[0][second] = two ^ dut.g_vc[1].u_vc.u_state.copy_q[0][second];
      end
      4: begin
        dut.g_vc[2].u_vc.u_state.copy_q[0][first] = !dut.g_vc[2].u_vc.u_state.copy_q[0][first];
        dut.g_vc[2].u_vc.u_state.copy_q[0][second] = two ^ dut.g_vc[2].u_vc.u_state.copy_q[0][second];
      end
      default: begin
        dut.g_vc[3].u_vc.u_state.copy_q[0][first] = !dut.g_vc[3].u_vc.u_state.copy_q[0][first];
        dut.g_vc[3].u_vc.u_state.copy_q[0][second] = two ^ dut.g_vc[3].u_vc.u_state.copy_q[0][second];
      end
    endcase
    expected[EV_CORRECTED]++;
  endtask

  `include "tb_inbuf_tests.svh"

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($urandom(seed));
    for (int v = 0; v < NUM_VCS; v++) begin
      charged[v]       = 0;
      rx_state[v]      = RX_IDLE;
      rx_pid[v]        = 0;
      out_index[v]     = 0;
      tx_length[v]     = 0;
      tx_position[v]   = 0;
      tx_pid[v]        = 0;
      aborts[v]        = 0;
      last_forward[v]  = 0;
      expect_aborts[v] = 0;
    end
    for (int e = 0; e < int'(EV_COUNT); e++) begin
      expected[e] = 0;
      observed[e] = 0;
    end

    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);

    run_test();
    finish_test();
  end

endmodule
