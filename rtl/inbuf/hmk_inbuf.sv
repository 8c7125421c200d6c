// =============================================================================
// hmk_inbuf.sv
// Shared input buffer of one port
// =============================================================================

module hmk_inbuf #(
    parameter int unsigned SLOTS    = hmk_pkg::INBUF_SLOTS,
    parameter int unsigned RESERVED = hmk_pkg::VC_RESERVED,
    parameter int unsigned SHARED   = hmk_pkg::SHARED_POOL
) (
    input  logic                   clk,
    input  logic                   rst_n,
           hmk_flit_if.sink        in,
           hmk_credit_if.source    credit,
           hmk_front_if.buffer     front,
           hmk_port_ctrl_if.buffer ctrl,
           hmk_timeout_if.buffer   timeout,
    output hmk_pkg::inbuf_events_t events
);

  import hmk_pkg::*;

  localparam int unsigned ADDR_W = $clog2(SLOTS);
  localparam int unsigned COUNT_W = $clog2(SLOTS + 2);
  localparam int unsigned NEXT_W = ADDR_W + 2;
  localparam int unsigned NEXT_CHECK_W = secded_check_w(NEXT_W);
  localparam int unsigned NEXT_WORD_W = NEXT_W + NEXT_CHECK_W;
  localparam logic [COUNT_W-1:0] RESERVED_COUNT = COUNT_W'(RESERVED);
  localparam logic [COUNT_W-1:0] SHARED_COUNT = COUNT_W'(SHARED);

  if (SLOTS != NUM_VCS * RESERVED + SHARED) begin : g_size_check
    $error("hmk_inbuf: SLOTS must equal the credits of four VCs and the pool");
  end

  // ---------------------------------------------------------------------------
  // Voted port state
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                            flush;
    logic                            restart;
    logic                            clear;
    logic                            clear_start;
    logic                            link_up;
    logic                            read_valid;
    logic [VC_W-1:0]                 read_vc;
    logic [ADDR_W-1:0]               read_slot;
    logic                            read_end;
    logic                            read_mark;
    logic                            read_successor;
    logic                            read_squash;
    logic                            credit_valid;
    logic [VC_W-1:0]                 credit_vc;
    logic [VC_W-1:0]                 credit_pointer;
    logic [NUM_VCS-1:0][COUNT_W-1:0] charged;
    logic [COUNT_W-1:0]              shared_used;
    logic                            ecc_corrected;
    logic                            head_discard;
    logic                            body_error;
    logic                            link_close;
    logic                            truncation;
  } port_t;

  port_t port_q;
  port_t port_d;
  logic  port_mismatch;

  hmk_tmr_reg #(
      .WIDTH      ($bits(port_t)),
      .RESET_VALUE('0)
  ) u_port (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (port_d),
      .q       (port_q),
      .mismatch(port_mismatch)
  );

  logic clear;
  logic clear_start;

  // The restart and the clear are registered here from the next restart, so
  // that the restart input reaches no path that leaves the buffer
  assign clear       = port_q.clear;
  assign clear_start = port_q.clear_start;

  // ---------------------------------------------------------------------------
  // Per-VC signals
  // ---------------------------------------------------------------------------

  logic       [NUM_VCS-1:0]              arrive;
  logic       [NUM_VCS-1:0]              room;
  logic       [NUM_VCS-1:0]              charge;
  logic       [NUM_VCS-1:0]              to_ram;
  logic       [NUM_VCS-1:0]              link_write;
  logic       [NUM_VCS-1:0]              arrive_end;
  logic       [NUM_VCS-1:0][        1:0] arrive_mark_by_pop;
  logic       [NUM_VCS-1:0][        2:0] staged;
  logic       [NUM_VCS-1:0][COUNT_W-1:0] fetchable;
  logic       [NUM_VCS-1:0]              front_mark;
  logic       [NUM_VCS-1:0]              stalled;
  logic       [NUM_VCS-1:0][ ADDR_W-1:0] fetch_slot;
  logic       [NUM_VCS-1:0]              fetch_end;
  logic       [NUM_VCS-1:0]              fetch_mark;
  logic       [NUM_VCS-1:0][ ADDR_W-1:0] tail_slot;
  logic       [NUM_VCS-1:0]              tail_end;
  logic       [NUM_VCS-1:0]              tail_mark;
  logic       [NUM_VCS-1:0]              land;
  logic       [NUM_VCS-1:0][        1:0] accept_by_pop;
  logic       [NUM_VCS-1:0]              accept;
  logic       [NUM_VCS-1:0]              pop;
  logic       [NUM_VCS-1:0]              service_request;
  logic       [NUM_VCS-1:0]              service_grant;
  logic       [NUM_VCS-1:0]              flush_request;
  logic       [NUM_VCS-1:0]              flush_grant;
  logic       [NUM_VCS-1:0][COUNT_W-1:0] held;
  logic       [NUM_VCS-1:0]              vc_corrected;
  logic       [NUM_VCS-1:0]              vc_head_discard;
  logic       [NUM_VCS-1:0]              vc_body_error;
  logic       [NUM_VCS-1:0]              vc_truncation;
  logic       [NUM_VCS-1:0]              vc_link_close;
  logic       [NUM_VCS-1:0]              vc_protocol_error;
  logic       [NUM_VCS-1:0]              vc_credit_violation;
  logic       [NUM_VCS-1:0]              vc_flit_in;
  logic       [NUM_VCS-1:0]              vc_packet_in;
  logic       [NUM_VCS-1:0]              vc_mismatch;
  logic       [NUM_VCS-1:0]              inflight;

  // ---------------------------------------------------------------------------
  // Arrival
  // ---------------------------------------------------------------------------

  flit_word_t                            arrive_word;
  logic                                  link_down;

  hmk_secded_enc #(
      .DATA_W (FLIT_BITS),
      .CHECK_W(FLIT_CHECK_W)
  ) u_arrive_enc (
      .data (in.flit),
      .check(arrive_word.check)
  );

  assign arrive_word.flit = in.flit;
  assign link_down        = port_q.link_up && !ctrl.link_up;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_decode
    assign arrive[v] = in.valid && (in.vc == VC_W'(v)) && !port_q.restart;
    assign pop[v] = front.pop && (front.pop_vc == VC_W'(v));
    assign room[v] = (port_q.charged[v] < RESERVED_COUNT) || (port_q.shared_used < SHARED_COUNT);
    assign inflight[v] = port_q.read_valid && (port_q.read_vc == VC_W'(v));
    assign land[v] = inflight[v] && !port_q.read_squash && !clear;
    assign accept[v] = accept_by_pop[v][pop[v]];
  end

  // Only the VC of the read in flight can land, so whether the landing is
  // taken follows from a pop of that VC alone
  logic [1:0] landed_by_pop;

  for (genvar p = 0; p < 2; p++) begin : g_landed
    logic [NUM_VCS-1:0] taken;

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      assign taken[v] = accept_by_pop[v][p];
    end

    assign landed_by_pop[p] = |taken;
  end

  // ---------------------------------------------------------------------------
  // Slot allocator
  // ---------------------------------------------------------------------------

  logic              slot_ready;
  logic [ADDR_W-1:0] alloc_slot;
  logic              release_valid;
  logic [ADDR_W-1:0] release_slot;
  logic              alloc_corrected;
  logic              alloc_uncorrectable;
  logic              alloc_mismatch;

  assign release_slot = port_q.read_slot;

  hmk_inbuf_alloc #(
      .SLOTS(SLOTS)
  ) u_alloc (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .take          (|to_ram),
      .ready         (slot_ready),
      .slot          (alloc_slot),
      .release_valid (release_valid),
      .release_slot  (release_slot),
      .corrected     (alloc_corrected),
      .uncorrectable (alloc_uncorrectable),
      .state_mismatch(alloc_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Data and next-pointer RAMs
  // ---------------------------------------------------------------------------

  logic                         read_issue;
  logic       [     ADDR_W-1:0] read_slot;
  flit_word_t                   data_rdata;
  logic                         next_we;
  logic       [     ADDR_W-1:0] next_waddr;
  logic       [NEXT_WORD_W-1:0] next_wdata;
  logic       [NEXT_WORD_W-1:0] next_rdata;

  hmk_ram_1r1w #(
      .WIDTH($bits(flit_word_t)),
      .DEPTH(SLOTS)
  ) u_data_ram (
      .clk  (clk),
      .we   (|to_ram),
      .waddr(alloc_slot),
      .wdata(arrive_word),
      .re   (read_issue),
      .raddr(read_slot),
      .rdata(data_rdata)
  );

  // Each next word also holds whether its successor ends a packet, so drains
  // never depend on a kind field that may be corrupted, and whether an error
  // end mark goes ahead of the successor. The mark depends on a pop of the
  // arriving VC, so the word is encoded for both and the pop selects it.
  logic [1:0][NEXT_WORD_W-1:0] next_word_by_pop;

  for (genvar p = 0; p < 2; p++) begin : g_next_word
    logic [      NEXT_W-1:0] field;
    logic [NEXT_CHECK_W-1:0] check;

    assign field = {arrive_mark_by_pop[in.vc][p], arrive_end[in.vc], alloc_slot};

    hmk_secded_enc #(
        .DATA_W (NEXT_W),
        .CHECK_W(NEXT_CHECK_W)
    ) u_enc (
        .data (field),
        .check(check)
    );

    assign next_word_by_pop[p] = {check, field};
  end

  assign next_we    = |link_write;
  assign next_waddr = tail_slot[in.vc];

  hmk_inbuf_select #(
      .WIDTH(NEXT_WORD_W)
  ) u_next_select (
      .strobe   (front.pop),
      .strobe_vc(front.pop_vc),
      .vc       (in.vc),
      .when_low (next_word_by_pop[0]),
      .when_high(next_word_by_pop[1]),
      .out      (next_wdata)
  );

  hmk_ram_1r1w #(
      .WIDTH(NEXT_WORD_W),
      .DEPTH(SLOTS)
  ) u_next_ram (
      .clk  (clk),
      .we   (next_we),
      .waddr(next_waddr),
      .wdata(next_wdata),
      .re   (read_issue),
      .raddr(read_slot),
      .rdata(next_rdata)
  );

  logic [NEXT_CHECK_W-1:0] next_syndrome;
  logic                    next_single;
  logic                    next_double;
  logic [      NEXT_W-1:0] next_fixed;
  logic                    next_checked;

  hmk_secded_dec #(
      .DATA_W (NEXT_W),
      .CHECK_W(NEXT_CHECK_W)
  ) u_next_dec (
      .data          (next_rdata[NEXT_W-1:0]),
      .check         (next_rdata[NEXT_WORD_W-1:NEXT_W]),
      .syndrome      (next_syndrome),
      .single_error  (next_single),
      .double_error  (next_double),
      .data_corrected(next_fixed)
  );

  // A next word is only meaningful when the successor was linked before the read
  assign next_checked = port_q.read_valid && port_q.read_successor && !port_q.read_squash && !clear;

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------

  // One read per cycle. A VC streams when its next read is issued while the
  // previous one lands, so the address comes straight from the next-pointer
  // RAM output. That pointer is used before its syndrome is known, and the
  // read is squashed a cycle later when the syndrome is not zero. Reads that
  // need a pop to find room are speculative and are dropped on landing when
  // staging is still full. A rejected landing stops them until the front
  // moves, or while the large-build switch marks the front packet as holding
  // its output VC.
  logic [NUM_VCS-1:0][2:0] need;
  logic [NUM_VCS-1:0]      eligible;
  logic [NUM_VCS-1:0]      pick;
  logic [NUM_VCS-1:0]      choose;
  logic [   VC_W-1:0]      read_vc;
  logic                    read_end;
  logic                    read_mark;
  logic                    read_successor;
  logic [        1:0]      read_squash_by_pop;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      need[v] = staged[v] + 3'(inflight[v] && !port_q.read_squash);
      if (inflight[v]) begin
        eligible[v] = !port_q.read_squash && (fetchable[v] >= COUNT_W'(2)) && !port_q.read_mark;
      end else begin
        eligible[v] = (fetchable[v] != '0) && !front_mark[v];
      end
      eligible[v] = eligible[v] && ((need[v] <= 3'd3) || !stalled[v] || front.granted[v]);
    end
  end

  // Fewest staged flits first, then the lowest VC. Every pair is compared at
  // once instead of walking the levels, to keep the pick shallow. The pick
  // sees registered state only, and a clear blocks it afterwards to keep the
  // restart input off the comparison.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      pick[v] = eligible[v];
      for (int u = 0; u < NUM_VCS; u++) begin
        if (u < v) begin
          pick[v] = pick[v] && !(eligible[u] && (need[u] <= need[v]));
        end else if (u > v) begin
          pick[v] = pick[v] && !(eligible[u] && (need[u] < need[v]));
        end
      end
    end
  end

  assign choose = clear ? '0 : pick;

  always_comb begin
    read_issue         = |choose;
    read_vc            = '0;
    read_slot          = '0;
    read_end           = 1'b0;
    read_mark          = 1'b0;
    read_successor     = 1'b0;
    read_squash_by_pop = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (pick[v]) begin
        read_vc = VC_W'(v);
        if (!inflight[v]) begin
          read_slot      = fetch_slot[v];
          read_end       = fetch_end[v];
          read_mark      = fetch_mark[v];
          read_successor = (fetchable[v] >= COUNT_W'(2));
        end else begin
          if (port_q.read_successor) begin
            read_slot = next_rdata[ADDR_W-1:0];
            read_end  = next_rdata[ADDR_W];
            read_mark = next_rdata[ADDR_W+1];
          end else begin
            read_slot = tail_slot[v];
            read_end  = tail_end[v];
            read_mark = tail_mark[v];
          end
          read_successor = (fetchable[v] >= COUNT_W'(3));
          // A dropped landing cancels the successor read issued beside it,
          // or a pop in the next cycle would stage the successor first
          for (int p = 0; p < 2; p++) begin
            read_squash_by_pop[p] = !landed_by_pop[p]
                || (port_q.read_successor && (next_syndrome != '0));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // VC queues
  // ---------------------------------------------------------------------------

  flit_word_t [NUM_VCS-1:0]              front_word;
  logic       [NUM_VCS-1:0][INDEX_W-1:0] front_index;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    hmk_inbuf_vc #(
        .VC   (v),
        .SLOTS(SLOTS)
    ) u_vc (
        .clk               (clk),
        .rst_n             (rst_n),
        .clear             (clear),
        .clear_start       (clear_start),
        .arrive            (arrive[v]),
        .arrive_word       (arrive_word),
        .room              (room[v]),
        .slot_ready        (slot_ready),
        .alloc_slot        (alloc_slot),
        .charge            (charge[v]),
        .to_ram            (to_ram[v]),
        .link_write        (link_write[v]),
        .arrive_end        (arrive_end[v]),
        .arrive_mark_by_pop(arrive_mark_by_pop[v]),
        .staged            (staged[v]),
        .fetchable         (fetchable[v]),
        .front_mark        (front_mark[v]),
        .stalled           (stalled[v]),
        .fetch_slot        (fetch_slot[v]),
        .fetch_end         (fetch_end[v]),
        .fetch_mark        (fetch_mark[v]),
        .tail_slot         (tail_slot[v]),
        .tail_end          (tail_end[v]),
        .tail_mark         (tail_mark[v]),
        .land              (land[v]),
        .land_word         (data_rdata),
        .land_end          (port_q.read_end),
        .land_mark         (port_q.read_mark),
        .land_successor    (port_q.read_successor),
        .next_slot         (next_fixed[ADDR_W-1:0]),
        .next_end          (next_fixed[ADDR_W]),
        .next_mark         (next_fixed[ADDR_W+1]),
        .accept_by_pop     (accept_by_pop[v]),
        .pop               (front.pop),
        .pop_vc            (front.pop_vc),
        .discard           (front.discard),
        .discard_vc        (front.discard_vc),
        .front_valid       (front.valid[v]),
        .front_next_valid  (front.next_valid[v]),
        .front_word        (front_word[v]),
        .front_index       (front_index[v]),
        .front_abort       (front.abort[v]),
        .front_empty       (front.empty[v]),
        .truncate          (timeout.truncate[v]),
        .link_down         (link_down),
        .service_request   (service_request[v]),
        .service_grant     (service_grant[v]),
        .flush_request     (flush_request[v]),
        .flush_grant       (flush_grant[v]),
        .held_flits        (held[v]),
        .busy              (timeout.busy[v]),
        .forward           (timeout.forward[v]),
        .ecc_corrected     (vc_corrected[v]),
        .head_discard      (vc_head_discard[v]),
        .body_error        (vc_body_error[v]),
        .truncation        (vc_truncation[v]),
        .link_close        (vc_link_close[v]),
        .protocol_error    (vc_protocol_error[v]),
        .credit_violation  (vc_credit_violation[v]),
        .flit_in           (vc_flit_in[v]),
        .packet_in         (vc_packet_in[v]),
        .state_mismatch    (vc_mismatch[v])
    );
  end

  assign front.word = front_word;
  assign front.index = front_index;

  // Lowest VC first, one service and one flushed packet per cycle
  assign service_grant = service_request & ~(service_request - NUM_VCS'(1));
  assign flush_grant = flush_request & ~(flush_request - NUM_VCS'(1));

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  // The events of the checks and the services leave through the port
  // register, one cycle after they occur, because the staging syndromes
  // decide them late in the cycle. A corrected next pointer is counted once,
  // when its flit is accepted.
  logic [1:0] corrected_by_pop;

  for (genvar p = 0; p < 2; p++) begin : g_corrected
    assign corrected_by_pop[p] = (|vc_corrected) || alloc_corrected || port_mismatch
        || alloc_mismatch || (|vc_mismatch) || (next_checked && next_single && landed_by_pop[p]);
  end

  assign events.ecc_corrected = port_q.ecc_corrected;
  assign events.head_discard = port_q.head_discard;
  assign events.body_error = port_q.body_error;
  assign events.flush = |flush_grant;
  assign events.credit_violation = |vc_credit_violation;
  assign events.protocol_error = |vc_protocol_error;
  assign events.link_close = port_q.link_close;
  assign events.truncation = port_q.truncation;
  assign events.flit_in = |vc_flit_in;
  assign events.packet_in = |vc_packet_in;

  // ---------------------------------------------------------------------------
  // Landing select
  // ---------------------------------------------------------------------------

  logic read_squash;
  logic corrected;

  hmk_inbuf_select #(
      .WIDTH(3)
  ) u_landing_select (
      .strobe   (front.pop),
      .strobe_vc(front.pop_vc),
      .vc       (port_q.read_vc),
      .when_low ({landed_by_pop[0], read_squash_by_pop[0], corrected_by_pop[0]}),
      .when_high({landed_by_pop[1], read_squash_by_pop[1], corrected_by_pop[1]}),
      .out      ({release_valid, read_squash, corrected})
  );

  // ---------------------------------------------------------------------------
  // Credit return
  // ---------------------------------------------------------------------------

  // A charged count mirrors the upstream credit count. It holds the flits in
  // the buffer and the credits not yet returned. A flit dropped on arrival
  // inside its credit is charged and returned, and a flit beyond its credit
  // is neither.
  logic [NUM_VCS-1:0] owed;
  logic [NUM_VCS-1:0] emit;
  logic [   VC_W-1:0] emit_vc;

  always_comb begin
    logic found;
    for (int v = 0; v < NUM_VCS; v++) begin
      owed[v] = (port_q.charged[v] != held[v]) && !port_q.restart;
    end
    emit    = '0;
    emit_vc = '0;
    found   = 1'b0;
    for (int step = 0; step < NUM_VCS; step++) begin
      logic [VC_W-1:0] v;
      v = port_q.credit_pointer + VC_W'(step);
      if (!found && owed[v]) begin
        emit[v] = 1'b1;
        emit_vc = v;
        found   = 1'b1;
      end
    end
  end

  always_comb begin
    logic grow;
    logic shrink;
    grow   = 1'b0;
    shrink = 1'b0;
    port_d = port_q;
    for (int v = 0; v < NUM_VCS; v++) begin
      port_d.charged[v] = port_q.charged[v] + COUNT_W'(charge[v]) - COUNT_W'(emit[v]);
      if (charge[v] && !emit[v] && (port_q.charged[v] >= RESERVED_COUNT)) begin
        grow = 1'b1;
      end
      if (emit[v] && !charge[v] && (port_q.charged[v] > RESERVED_COUNT)) begin
        shrink = 1'b1;
      end
    end
    port_d.shared_used = port_q.shared_used + COUNT_W'(grow) - COUNT_W'(shrink);
    port_d.credit_valid = |emit;
    port_d.credit_vc = emit_vc;
    port_d.credit_pointer = (|emit) ? emit_vc + 1'b1 : port_q.credit_pointer;

    // Read in flight
    port_d.read_valid = read_issue;
    port_d.read_vc = read_vc;
    port_d.read_slot = read_slot;
    port_d.read_end = read_end;
    port_d.read_mark = read_mark;
    port_d.read_successor = read_successor;
    port_d.read_squash = read_squash;

    // Registered events
    port_d.ecc_corrected = corrected;
    port_d.head_discard = |vc_head_discard;
    port_d.body_error = |vc_body_error;
    port_d.link_close = |vc_link_close;
    port_d.truncation = |vc_truncation;

    // Flush on a broken list or free list
    port_d.flush = !port_q.restart && ((next_checked && next_double) || alloc_uncorrectable);
    port_d.link_up = ctrl.link_up;

    // A restart can follow a flush in the next cycle, and each one counts the
    // packets that are in the buffer when it starts
    port_d.restart = ctrl.restart_next;
    port_d.clear = port_d.flush || ctrl.restart_next;
    port_d.clear_start = port_d.flush || (ctrl.restart_next && !port_q.restart);

    // A restarted port starts from zero credits, like its peer's mirror
    if (port_q.restart) begin
      port_d.charged      = '0;
      port_d.shared_used  = '0;
      port_d.credit_valid = 1'b0;
      port_d.read_valid   = 1'b0;
    end
  end

  assign credit.valid     = port_q.credit_valid;
  assign credit.vc        = port_q.credit_vc;
  // The flush cycle is the restart request. The fault unit starts the
  // restart in the next cycle, so a request held longer would lengthen it.
  assign ctrl.restart_req = port_q.flush;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_held
    assign ctrl.held[v] = HELD_W'(port_q.charged[v]);
  end

endmodule
