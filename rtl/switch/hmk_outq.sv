// =============================================================================
// hmk_outq.sv
// Output queue with credit mirror and codeword check
// =============================================================================

module hmk_outq #(
    parameter int unsigned PORT = 0,
    parameter int unsigned RESERVED   = (PORT == hmk_pkg::MGMT_PORT) ? hmk_pkg::MGMT_VC_RESERVED
                                                                   : hmk_pkg::VC_RESERVED,
    parameter int unsigned SHARED     = (PORT == hmk_pkg::MGMT_PORT) ? hmk_pkg::MGMT_SHARED_POOL
                                                                   : hmk_pkg::SHARED_POOL,
    parameter int unsigned FIFO_DEPTH = 8,
    parameter int unsigned LANE_DEPTH = hmk_pkg::OUTQ_LANE_DEPTH,
    parameter int unsigned IN_FLIGHT = hmk_pkg::OUTQ_IN_FLIGHT
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
           hmk_xbar_if.outq                                 in,
           hmk_outcredit_if.outq                            credit,
           hmk_credit_if.sink                               rx_credit,
           hmk_mirror_if.outq                               mirror,
           hmk_txq_if.source                                tx,
           hmk_cfg_if.unit                                  cfg,
    output logic                  [hmk_pkg::ESTIMATE_W-1:0] estimate,
    output logic                  [    hmk_pkg::HINT_W-1:0] hint,
    input  logic                                            port_dead,
    output hmk_pkg::outq_events_t                           events,
    output logic                  [                    1:0] dead_heads,
    output logic                  [                    2:0] control_refund,
    output logic                                            vote_corrected
);

  import hmk_pkg::*;

  // FIFO room is checked against the credit threshold instead of full
  /* verilator lint_off PINCONNECTEMPTY */

  // The flag is registered and the crossbar takes a cycle, so grants of
  // three cycles can land before the queue count shows them. A build with a
  // longer path from the grant to this queue raises IN_FLIGHT.
  localparam int unsigned PENDING_W = $clog2(FIFO_DEPTH + LANE_DEPTH + IN_FLIGHT + 3);
  localparam int unsigned TOTAL_W = CREDIT_W + 2;
  localparam int unsigned PULSE_W = 3;
  localparam int unsigned SOURCES = 2;
  localparam int unsigned SOURCE_CONTROL = 0;
  localparam int unsigned SOURCE_BULK = 1;

  if (FIFO_DEPTH < 2 * IN_FLIGHT || LANE_DEPTH < 2 * IN_FLIGHT) begin : g_depth_check
    $error("hmk_outq: queue depths must be at least 2 * IN_FLIGHT");
  end

  typedef struct packed {
    logic            convert;
    logic            drop;
    logic            spent;
    logic            last;
    logic            counted;
    logic [VC_W-1:0] vc;
  } tag_t;

  typedef struct packed {
    xbar_word_t word;
    tag_t       tag;
  } entry_t;

  // The fix register holds the corrected fields and the tag of one source.
  // cut drops the rest of a packet whose queued word had a double error.
  typedef struct packed {
    logic       valid;
    logic       cut;
    tag_t       tag;
    xbar_flit_t fields;
  } fix_t;

  typedef struct packed {
    logic [1:0] corrected;
    logic [1:0] failed;
  } backlog_t;

  typedef struct packed {
    logic [NUM_VCS-1:0]      spend;
    logic [NUM_VCS-1:0][PULSE_W-1:0] retired;
    logic [NUM_VCS-1:0][PULSE_W-1:0] refund;
  } pulse_t;

  // Input check state per output VC
  typedef struct packed {
    logic               open;
    logic               drop;
    logic [INDEX_W-1:0] next_index;
  } check_state_t;

  // Transmit state per output VC
  typedef struct packed {
    logic open;
    logic drop;
    logic table_addressed;
    logic epoch;
  } send_state_t;

  typedef struct packed {
    logic [NUM_VCS-1:0][CREDIT_W-1:0]  count;
    logic [NUM_VCS-1:0][PENDING_W-1:0] pending;
  } mirror_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------

  logic                                                      dead;
  logic         [        XBAR_CHECK_W-1:0]                   in_syndrome;
  logic                                                      in_single;
  logic                                                      in_double;
  xbar_flit_t                                                in_fields;
  kind_e                                                     in_kind;
  logic         [                VC_W-1:0]                   in_vc;
  kind_e                                                     raw_kind;
  logic         [                VC_W-1:0]                   raw_vc;
  logic                                                      raw_zero;
  logic                                                      in_start;
  logic                                                      in_end;
  logic                                                      in_clean_end;
  logic                                                      in_port_ok;
  logic                                                      in_sequence_ok;
  logic                                                      in_fail;
  logic                                                      in_keep;
  logic                                                      in_convert;
  logic                                                      in_keep_raw;
  logic                                                      in_convert_raw;
  logic         [             NUM_VCS-1:0]                   keep_raw;
  logic         [             NUM_VCS-1:0]                   convert_raw;
  logic                                                      in_spent;
  logic                                                      in_spent_raw;
  logic                                                      in_drop_now;
  entry_t                                                    in_entry;
  tag_t                                                      bypass_tag;
  check_state_t [             NUM_VCS-1:0]                   check_q;
  check_state_t [             NUM_VCS-1:0]                   check_next;

  logic         [             SOURCES-1:0]                   queue_push;
  logic         [             SOURCES-1:0]                   queue_pop;
  entry_t       [             SOURCES-1:0]                   queue_head;
  logic         [             SOURCES-1:0]                   queue_empty;
  logic         [$clog2(LANE_DEPTH+1)-1:0]                   lane_count;
  logic         [$clog2(FIFO_DEPTH+1)-1:0]                   fifo_count;
  fix_t         [             SOURCES-1:0]                   fix_q;
  fix_t         [             SOURCES-1:0]                   fix_d;
  logic         [             SOURCES-1:0]                   fix_we;
  logic         [             SOURCES-1:0]                   fix_mismatch;
  logic         [             SOURCES-1:0]                   queue_corrected;
  logic         [             SOURCES-1:0]                   fix_load;
  logic         [             SOURCES-1:0]                   arrive;
  logic         [             SOURCES-1:0]                   bypass_offer;
  logic         [             SOURCES-1:0]                   bypass_offer_raw;
  tag_t         [             SOURCES-1:0]                   source_raw_tag;
  logic         [             SOURCES-1:0]                   source_valid;
  logic         [             SOURCES-1:0]                   source_clean;
  logic         [             SOURCES-1:0]                   source_held;
  logic         [             SOURCES-1:0]                   source_waiting;
  logic         [             SOURCES-1:0]                   source_present;
  tag_t         [             SOURCES-1:0]                   source_tag;
  xbar_flit_t   [             SOURCES-1:0]                   source_fields;
  xbar_flit_t   [             SOURCES-1:0]                   source_corrected;
  xbar_flit_t   [             SOURCES-1:0]                   head_corrected;
  logic         [             SOURCES-1:0]                   head_single;
  logic         [             SOURCES-1:0]                   head_double;
  logic         [             SOURCES-1:0]                   head_zero;
  logic         [             SOURCES-1:0]                   stage_corrected;
  logic         [             SOURCES-1:0]                   stage_failed;
  logic         [             SOURCES-1:0][XBAR_CHECK_W-1:0] head_syndrome;
  flit_t        [             SOURCES-1:0]                   source_flit;
  logic         [             SOURCES-1:0]                   source_discard;
  logic         [             SOURCES-1:0]                   source_consumed;
  logic         [             SOURCES-1:0]                   source_sent;
  logic         [             SOURCES-1:0]                   bypass_taken;
  logic                                                      send_bulk;
  send_state_t  [             NUM_VCS-1:0]                   send_q;
  send_state_t  [             NUM_VCS-1:0]                   send_next;

  mirror_t                                                   mirror_q;
  mirror_t                                                   mirror_next;
  pulse_t                                                    pulse_q;
  pulse_t                                                    pulse_d;
  logic                                                      pulse_mismatch;
  logic         [             NUM_VCS-1:0]                   spend_q;
  logic         [             NUM_VCS-1:0][       PULSE_W-1:0] refund_q;
  logic         [             NUM_VCS-1:0][       PULSE_W-1:0] retired_q;
  logic         [             NUM_VCS-1:0][       PULSE_W-1:0] retired_d;
  logic         [             NUM_VCS-1:0][       PULSE_W-1:0] refund_d;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [             NUM_VCS-1:0]                   pending_wrap;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [             NUM_VCS-1:0][    CREDIT_W-1:0] over_q;
  logic         [             NUM_VCS-1:0][    CREDIT_W-1:0] over_d;
  logic                                                      over_mismatch;
  logic                                                      check_mismatch;
  logic                                                      send_mismatch;
  logic                                                      mirror_mismatch;
  logic                                                      flag_mismatch;
  logic                                                      events_mismatch;
  logic         [             TOTAL_W-1:0]                   shared_sum;
  logic         [             TOTAL_W-1:0]                   total_sum;
  logic         [             NUM_VCS-1:0]                   mirror_ok;
  logic                                                      lane_room;
  logic                                                      fifo_room;

  // Only a death drops here. A port that is down, retraining, masked or
  // disabled keeps its packets and sends them on credits once the link is up.
  assign dead = (PORT != MGMT_PORT) && port_dead;

  // ---------------------------------------------------------------------------
  // Head rewrite
  // ---------------------------------------------------------------------------

  function automatic flit_t outgoing(input flit_t received, input rewrite_t rewrite,
                                     input logic convert);
    head_path_t head;
    flit_t      flit;
    flit = received;
    head = head_path_t'(received.data);
    if (convert) begin
      flit.kind = KIND_ERROR;
      flit.data = '0;
    end else if ((received.kind == KIND_HEAD) || (received.kind == KIND_SINGLE)) begin
      if (rewrite.strip) begin
        head.count = head.count - HOP_COUNT_W'(1'b1);
        head.hop0  = head.hop1;
        head.hop1  = head.hop2;
        head.hop2  = head.hop3;
        head.hop3  = head.hop4;
        head.hop4  = '0;
      end
      if (rewrite.set_misroute) begin
        head.misroute = 1'b1;
      end
      if (rewrite.stamp) begin
        head.epoch = rewrite.epoch;
      end
      flit.data = FLIT_W'(head);
    end
    return flit;
  endfunction

  function automatic logic is_end_kind(input kind_e kind);
    return (kind == KIND_TAIL) || (kind == KIND_SINGLE) || (kind == KIND_ERROR);
  endfunction

  function automatic logic is_start_kind(input kind_e kind);
    return (kind == KIND_HEAD) || (kind == KIND_SINGLE);
  endfunction

  function automatic logic sequence_ok(input kind_e kind, input logic [INDEX_W-1:0] index,
                                       input logic open, input logic [INDEX_W-1:0] next_index);
    if (is_start_kind(kind)) begin
      return !open && (index == '0);
    end
    if ((kind == KIND_BODY) || (kind == KIND_TAIL) || (kind == KIND_ERROR)) begin
      return open && (index == next_index);
    end
    return 1'b0;
  endfunction

  // A failing flit closes an open packet with an error end mark and drops
  // the rest of it. A failing flit with no packet open is dropped, because
  // downstream has nothing to close. A clean head or a clean end leaves the
  // drop state.
  function automatic logic [1:0] decide(input logic valid, input logic start, input logic fail,
                                        input logic open, input logic drop);
    if (!valid || (drop && !(start && !fail))) begin
      return 2'b00;
    end
    if (fail) begin
      return {open, open};
    end
    return 2'b10;
  endfunction

  // ===========================================================================
  // Input check
  // ===========================================================================

  // The corrected word drives every decision and every state update. The
  // queue keeps the word as received, so the transmit path never waits for a
  // correction.
  hmk_secded_dec #(
      .DATA_W (XBAR_BITS),
      .CHECK_W(XBAR_CHECK_W)
  ) u_in_dec (
      .data          (in.word.flit),
      .check         (in.word.check),
      .syndrome      (in_syndrome),
      .single_error  (in_single),
      .double_error  (in_double),
      .data_corrected(in_fields)
  );

  assign in_kind      = in_fields.flit.kind;
  assign in_vc        = in_fields.vc;
  assign in_start     = is_start_kind(in_kind);
  assign in_end       = is_end_kind(in_kind);
  assign in_port_ok   = (in_fields.port == PORT_W'(PORT));
  assign in_clean_end = in_end && !in_double && in_port_ok;
  assign in_fail      = in_double || !in_port_ok || !in_sequence_ok;

  always_comb begin
    in_sequence_ok =
        sequence_ok(in_kind, in_fields.index, check_q[in_vc].open, check_q[in_vc].next_index);
    {in_keep, in_convert} =
        decide(in.valid, in_start, in_fail, check_q[in_vc].open, check_q[in_vc].drop);
  end

  always_comb begin
    check_next = check_q;
    if (in.valid) begin
      if (check_q[in_vc].drop && !(in_start && !in_fail)) begin
        if (in_clean_end) begin
          check_next[in_vc].drop = 1'b0;
        end
      end else if (in_fail) begin
        check_next[in_vc].open = 1'b0;
        check_next[in_vc].drop = 1'b1;
      end else begin
        check_next[in_vc].drop = 1'b0;
        check_next[in_vc].open = !in_end;
        check_next[in_vc].next_index = in_fields.index + INDEX_W'(1'b1);
      end
    end
  end

  // The bypass decides on the word as read. This matches the corrected
  // decision whenever the syndrome is zero, which is the only case in which
  // the bypass sends, and keeps the decoder off the transmit path.
  assign raw_kind = in.word.flit.flit.kind;
  assign raw_vc   = in.word.flit.vc;
  assign raw_zero = (in_syndrome == '0);

  // Every VC decides from its own check state and the VC of the word picks
  // one decision last, so the VC0 lane offer needs no select at all
  always_comb begin
    logic raw_fail;
    for (int v = 0; v < NUM_VCS; v++) begin
      raw_fail = (in.word.flit.port != PORT_W'(PORT)) ||
          !sequence_ok(raw_kind, in.word.flit.index, check_q[v].open, check_q[v].next_index);
      {keep_raw[v], convert_raw[v]} =
          decide(in.valid, is_start_kind(raw_kind), raw_fail, check_q[v].open, check_q[v].drop);
    end
  end

  assign in_keep_raw    = keep_raw[raw_vc];
  assign in_convert_raw = convert_raw[raw_vc];

  hmk_tmr_reg #(
      .WIDTH      ($bits(check_q)),
      .RESET_VALUE('0)
  ) u_check_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (check_next),
      .q       (check_q),
      .mismatch(check_mismatch)
  );

  // A flit granted without a credit is neither retired nor refunded
  assign in_spent                         = in.paid;
  assign in_spent_raw                     = in.paid;

  // A clean word that fails the check is dropped on arrival. A word with a
  // non-zero syndrome is queued whatever the check says and carries the
  // corrected decision, so the decoder never steers the queue controls.
  assign in_drop_now                      = in.valid && raw_zero && !in_keep_raw;

  assign in_entry.word                    = in.word;
  assign in_entry.tag.convert             = in_convert;
  assign in_entry.tag.drop                = !in_keep;
  assign in_entry.tag.spent               = in_spent;
  assign in_entry.tag.last                = in_end;
  assign in_entry.tag.counted             = in_single;
  assign in_entry.tag.vc                  = in_vc;

  assign bypass_tag.convert               = in_convert_raw;
  assign bypass_tag.drop                  = 1'b0;
  assign bypass_tag.spent                 = in_spent_raw;
  assign bypass_tag.last                  = is_end_kind(raw_kind);
  assign bypass_tag.counted               = 1'b0;
  assign bypass_tag.vc                    = raw_vc;

  // ===========================================================================
  // Staging
  // ===========================================================================

  // VC0 has its own lane, so a bulk flit never holds up a VC0 flit here
  assign arrive[SOURCE_CONTROL]           = in.valid && (in_vc == VC_W'(VC_CONTROL));
  assign arrive[SOURCE_BULK]              = in.valid && (in_vc != VC_W'(VC_CONTROL));
  assign bypass_offer_raw[SOURCE_CONTROL] = keep_raw[VC_CONTROL] && (raw_vc == VC_W'(VC_CONTROL));
  assign bypass_offer_raw[SOURCE_BULK]    = in_keep_raw && (raw_vc != VC_W'(VC_CONTROL));

  for (genvar s = 0; s < SOURCES; s++) begin : g_offer
    assign bypass_offer[s] = arrive[s] && (!raw_zero || in_keep_raw);
  end

  hmk_outq_fifo #(
      .WORD_W($bits(xbar_word_t)),
      .TAG_W ($bits(tag_t)),
      .DEPTH (LANE_DEPTH)
  ) u_lane (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (queue_push[SOURCE_CONTROL]),
      .wdata_word(in_entry.word),
      .wdata_tag (in_entry.tag),
      .pop       (queue_pop[SOURCE_CONTROL]),
      .rdata_word(queue_head[SOURCE_CONTROL].word),
      .rdata_tag (queue_head[SOURCE_CONTROL].tag),
      .full      (),
      .empty     (queue_empty[SOURCE_CONTROL]),
      .count     (lane_count),
      .corrected (queue_corrected[SOURCE_CONTROL])
  );

  hmk_outq_fifo #(
      .WORD_W($bits(xbar_word_t)),
      .TAG_W ($bits(tag_t)),
      .DEPTH (FIFO_DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (queue_push[SOURCE_BULK]),
      .wdata_word(in_entry.word),
      .wdata_tag (in_entry.tag),
      .pop       (queue_pop[SOURCE_BULK]),
      .rdata_word(queue_head[SOURCE_BULK].word),
      .rdata_tag (queue_head[SOURCE_BULK].tag),
      .full      (),
      .empty     (queue_empty[SOURCE_BULK]),
      .count     (fifo_count),
      .corrected (queue_corrected[SOURCE_BULK])
  );

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------

  // Each source is the fix register, else the queue head, else the flit
  // arriving now. A word with a non-zero syndrome is not sent as read. Its
  // corrected copy goes to the fix register and is sent one cycle later.
  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    assign source_valid[s] = fix_q[s].valid || !queue_empty[s] || bypass_offer[s];

    // Only the queue head passes this decoder. The arriving word reuses the
    // input check decoder, and only the results are selected.
    hmk_secded_dec #(
        .DATA_W (XBAR_BITS),
        .CHECK_W(XBAR_CHECK_W)
    ) u_dec (
        .data          (queue_head[s].word.flit),
        .check         (queue_head[s].word.check),
        .syndrome      (head_syndrome[s]),
        .single_error  (head_single[s]),
        .double_error  (head_double[s]),
        .data_corrected(head_corrected[s])
    );

    assign head_zero[s]        = (head_syndrome[s] == '0);
    assign source_raw_tag[s]   = queue_empty[s] ? in_entry.tag : queue_head[s].tag;
    assign source_corrected[s] = queue_empty[s] ? in_fields : head_corrected[s];

    // A dropped or converted head needs no correction, since none of its
    // data leaves the port
    always_comb begin
      if (fix_q[s].valid) begin
        source_tag[s]    = fix_q[s].tag;
        source_fields[s] = fix_q[s].fields;
        source_clean[s]  = 1'b1;
      end else if (!queue_empty[s]) begin
        source_tag[s] = queue_head[s].tag;
        source_fields[s] = queue_head[s].word.flit;
        source_clean[s] = queue_head[s].tag.drop || queue_head[s].tag.convert || head_zero[s];
      end else begin
        source_tag[s]    = bypass_tag;
        source_fields[s] = in.word.flit;
        source_clean[s]  = raw_zero;
      end
    end

    assign source_held[s] = fix_q[s].valid || (!queue_empty[s] && source_clean[s]);
    assign source_waiting[s] = source_held[s] || (queue_empty[s] && bypass_offer_raw[s]);
    assign source_present[s] = source_held[s]
        || (queue_empty[s] && bypass_offer_raw[s] && raw_zero);
    assign source_flit[s] = outgoing(
        source_fields[s].flit, source_fields[s].rewrite, source_tag[s].convert
    );
    assign source_discard[s] = dead || send_q[source_tag[s].vc].drop || source_tag[s].drop;
    assign fix_load[s] = source_valid[s] && !source_clean[s];

    // Errors found in a queued word. A single error that the input check
    // already counted is repaired here again but not counted twice.
    assign stage_corrected[s] = fix_load[s] && !queue_empty[s] && head_single[s]
        && !queue_head[s].tag.counted;
    assign stage_failed[s] = fix_load[s] && !queue_empty[s] && head_double[s];

    // Fix register. A queued word with a double error becomes an error end
    // mark when its packet is open on the link, and is dropped otherwise.
    // Its framing comes from the voted tag, because its kind is not known.
    always_comb begin
      fix_we[s] = fix_load[s] || source_consumed[s];
      fix_d[s]  = '0;
      if (fix_load[s]) begin
        fix_d[s].valid  = 1'b1;
        fix_d[s].tag    = source_raw_tag[s];
        fix_d[s].fields = source_corrected[s];
        if (stage_failed[s]) begin
          fix_d[s].cut         = !source_raw_tag[s].last;
          fix_d[s].tag.convert = send_q[source_raw_tag[s].vc].open;
          fix_d[s].tag.drop    = !send_q[source_raw_tag[s].vc].open;
        end
      end
    end

    hmk_tmr_reg #(
        .WIDTH      ($bits(fix_t)),
        .RESET_VALUE('0)
    ) u_fix (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (fix_we[s]),
        .d       (fix_d[s]),
        .q       (fix_q[s]),
        .mismatch(fix_mismatch[s])
    );

    assign source_consumed[s] = source_present[s] && (source_discard[s] || source_sent[s]);
    assign queue_pop[s] = !fix_q[s].valid && !queue_empty[s] && (source_consumed[s] || fix_load[s]);
    assign bypass_taken[s]    = !fix_q[s].valid && queue_empty[s] && bypass_offer[s]
        && (source_consumed[s] || fix_load[s]);
    assign queue_push[s] = bypass_offer[s] && !bypass_taken[s];
  end

  // ---------------------------------------------------------------------------
  // Transmit select
  // ---------------------------------------------------------------------------

  // Nothing is offered in reset, when a flit arriving from the crossbar
  // would still pass the bypass. The select does not wait for the syndrome
  // of the arriving word, so a VC0 word that needs correction costs the bulk
  // source its cycle.
  always_comb begin
    send_bulk = !(source_waiting[SOURCE_CONTROL] && !source_discard[SOURCE_CONTROL]);
    tx.valid = rst_n && (send_bulk ? (source_present[SOURCE_BULK] && !source_discard[SOURCE_BULK])
                                   : source_present[SOURCE_CONTROL]);
    tx.vc = send_bulk ? source_tag[SOURCE_BULK].vc : source_tag[SOURCE_CONTROL].vc;
    tx.flit = send_bulk ? source_flit[SOURCE_BULK] : source_flit[SOURCE_CONTROL];
    source_sent[SOURCE_CONTROL] = tx.valid && tx.ready && !send_bulk;
    source_sent[SOURCE_BULK] = tx.valid && tx.ready && send_bulk;
  end

  // ---------------------------------------------------------------------------
  // Transmit state
  // ---------------------------------------------------------------------------

  // A packet left open by a dead link or a peer restart is dropped to its end.
  // A word dropped by the input check never reached the transmit side.
  always_comb begin
    send_next = send_q;
    for (int s = 0; s < SOURCES; s++) begin
      if (source_consumed[s] && !source_tag[s].drop) begin
        if (source_discard[s]) begin
          send_next[source_tag[s].vc].drop = !is_end_kind(source_flit[s].kind);
          send_next[source_tag[s].vc].open = 1'b0;
        end else if (is_start_kind(source_flit[s].kind)) begin
          send_next[source_tag[s].vc].open            = !is_end_kind(source_flit[s].kind);
          send_next[source_tag[s].vc].table_addressed = !source_flit[s].data[FLIT_W-1];
          send_next[source_tag[s].vc].epoch           = source_flit[s].data[FLIT_W-2];
        end else if (is_end_kind(source_flit[s].kind)) begin
          send_next[source_tag[s].vc].open = 1'b0;
        end
      end
      if (source_consumed[s] && fix_q[s].valid && fix_q[s].cut) begin
        send_next[source_tag[s].vc].open = 1'b0;
        send_next[source_tag[s].vc].drop = 1'b1;
      end
    end
    if (dead || mirror.load) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (send_next[v].open) begin
          send_next[v].open = 1'b0;
          send_next[v].drop = 1'b1;
        end
      end
    end
  end

  hmk_tmr_reg #(
      .WIDTH      ($bits(send_q)),
      .RESET_VALUE('0)
  ) u_send_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (send_next),
      .q       (send_q),
      .mismatch(send_mismatch)
  );

  // ===========================================================================
  // Credit mirror
  // ===========================================================================

  // Spends, retirements and refunds are registered before they reach the
  // counters. The available test counts a registered spend as already made,
  // and a late retirement or refund only delays a credit.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      pulse_d.spend[v] = credit.spend && (credit.spend_vc == VC_W'(v));
    end
    pulse_d.retired = retired_d;
    pulse_d.refund  = refund_d;
  end

  hmk_tmr_reg #(
      .WIDTH      ($bits(pulse_t)),
      .RESET_VALUE('0)
  ) u_pulse (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (pulse_d),
      .q       (pulse_q),
      .mismatch(pulse_mismatch)
  );

  assign spend_q        = pulse_q.spend;
  assign retired_q      = pulse_q.retired;
  assign refund_q       = pulse_q.refund;
  assign control_refund = pulse_q.refund[VC_CONTROL];

  // Retired flits leave the pending count, and discarded ones also return a
  // credit. A credit given back unused by the assigner counts as both.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      refund_d[v]  = '0;
      retired_d[v] = '0;
      if (in_drop_now && in_spent_raw && (raw_vc == VC_W'(v))) begin
        refund_d[v]  = refund_d[v] + PULSE_W'(1);
        retired_d[v] = retired_d[v] + PULSE_W'(1);
      end
      for (int s = 0; s < SOURCES; s++) begin
        if (source_consumed[s] && source_tag[s].spent && (source_tag[s].vc == VC_W'(v))) begin
          retired_d[v] = retired_d[v] + PULSE_W'(1);
          if (source_discard[s]) begin
            refund_d[v] = refund_d[v] + PULSE_W'(1);
          end
        end
      end
      if (credit.give_back && (credit.give_back_vc == VC_W'(v))) begin
        refund_d[v]  = refund_d[v] + PULSE_W'(1);
        retired_d[v] = retired_d[v] + PULSE_W'(1);
      end
    end
  end

  // On a peer restart the count becomes the peer's held count plus every
  // flit spent here and not yet retired. A flit retired in the load cycle is
  // still in that sum, and its refund arrives a cycle later, so it is counted
  // exactly once.
  always_comb begin
    logic [ CREDIT_W+1:0] count;
    logic [PENDING_W+1:0] pending;
    mirror_next = mirror_q;
    for (int v = 0; v < NUM_VCS; v++) begin
      pending = {2'b00, mirror_q.pending[v]} + {{(PENDING_W+1){1'b0}}, spend_q[v]}
          - (PENDING_W+2)'(retired_q[v]);
      pending_wrap[v] = !pending[PENDING_W+1] && pending[PENDING_W];
      if (pending[PENDING_W+1]) begin
        pending = '0;
      end
      mirror_next.pending[v] = pending[PENDING_W-1:0];

      if (mirror.load) begin
        count = {{(CREDIT_W-HELD_W+2){1'b0}}, mirror.count[v]}
            + {{(CREDIT_W-PENDING_W+2){1'b0}}, mirror_next.pending[v]};
      end else begin
        count = {2'b00, mirror_q.count[v]} + {{(CREDIT_W+1){1'b0}}, spend_q[v]}
            - {{(CREDIT_W+1){1'b0}}, rx_credit.valid && (rx_credit.vc == VC_W'(v))}
            - (CREDIT_W+2)'(refund_q[v]);
        if (count[CREDIT_W+1]) begin
          count = '0;
        end
      end
      mirror_next.count[v] = count[CREDIT_W-1:0];
      over_d[v] = (mirror_next.count[v] > CREDIT_W'(RESERVED))
          ? mirror_next.count[v] - CREDIT_W'(RESERVED) : '0;
    end
  end

  hmk_tmr_reg #(
      .WIDTH      ($bits(mirror_t)),
      .RESET_VALUE('0)
  ) u_mirror (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (mirror_next),
      .q       (mirror_q),
      .mismatch(mirror_mismatch)
  );

  // Each VC's share of the pool is registered next to its count and summed in
  // the cycle it is used, so the sum is exact for the current counts
  hmk_tmr_reg #(
      .WIDTH      ($bits(over_q)),
      .RESET_VALUE('0)
  ) u_over (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (over_d),
      .q       (over_q),
      .mismatch(over_mismatch)
  );

  always_comb begin
    shared_sum = '0;
    total_sum  = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      shared_sum = shared_sum + TOTAL_W'(over_q[v]);
      total_sum  = total_sum + TOTAL_W'(mirror_q.count[v]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      estimate <= '0;
      hint     <= '0;
    end else begin
      estimate <= ((total_sum >> 3) > TOTAL_W'((1 << ESTIMATE_W) - 1))
          ? '1 : ESTIMATE_W'(total_sum >> 3);
      hint <= ((total_sum >> 5) > TOTAL_W'((1 << HINT_W) - 1)) ? '1 : HINT_W'(total_sum >> 5);
    end
  end

  // ---------------------------------------------------------------------------
  // Available
  // ---------------------------------------------------------------------------

  // The flag is registered for the next cycle. The spend of this cycle comes
  // late from the output stage, so both outcomes are computed and the spend
  // selects one. A spend counts against the pool whatever its VC, which is
  // exact for the reserved part and at most one credit short in the pool.
  logic [NUM_VCS-1:0] reserved_ok_idle;
  logic [NUM_VCS-1:0] reserved_ok_spent;
  logic               pool_ok_idle;
  logic               pool_ok_spent;
  logic [NUM_VCS-1:0] spend_now;
  logic [NUM_VCS-1:0] available_d;
  logic [NUM_VCS-1:0] available_q;

  assign pool_ok_idle  = (shared_sum + TOTAL_W'(|spend_q)) < TOTAL_W'(SHARED);
  assign pool_ok_spent = (shared_sum + TOTAL_W'(|spend_q) + TOTAL_W'(1'b1)) < TOTAL_W'(SHARED);

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      reserved_ok_idle[v] =
          ({2'b00, mirror_q.count[v]} + (CREDIT_W+2)'(spend_q[v])) < (CREDIT_W+2)'(RESERVED);
      reserved_ok_spent[v] =
          ({2'b00, mirror_q.count[v]} + (CREDIT_W+2)'(spend_q[v]) + (CREDIT_W+2)'(1'b1))
          < (CREDIT_W+2)'(RESERVED);
    end
  end

  assign lane_room = lane_count <= ($bits(lane_count))'(LANE_DEPTH - IN_FLIGHT);
  assign fifo_room = fifo_count <= ($bits(fifo_count))'(FIFO_DEPTH - IN_FLIGHT);

  // A load replaces the counts at the end of its cycle, so nothing is granted
  // in it or on a flag computed from the old counts
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      spend_now[v] = credit.spend && (credit.spend_vc == VC_W'(v));
      mirror_ok[v] = (spend_now[v] ? reserved_ok_spent[v] : reserved_ok_idle[v])
          || (credit.spend ? pool_ok_spent : pool_ok_idle);
      available_d[v] = mirror_ok[v] && !mirror.load && ((v == VC_CONTROL) ? lane_room : fifo_room);
    end
  end

  hmk_tmr_reg #(
      .WIDTH      (NUM_VCS),
      .RESET_VALUE('0)
  ) u_available (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (available_d),
      .q       (available_q),
      .mismatch(flag_mismatch)
  );

  // A dead port takes no flit on a credit, so the rest of a committed packet
  // waits at its input for the packet timer. Its error end mark passes the
  // switch without a credit on the dead flag.
  assign credit.available = available_q & {NUM_VCS{!mirror.load && !dead}};
  assign credit.room      = {fifo_room, lane_room};
  assign tx.coming        = in.coming;

  assign credit.dead      = dead;

  // ===========================================================================
  // Events
  // ===========================================================================

  logic                    sent_any;
  logic         [VC_W-1:0] sent_vc;
  flit_t                   sent_flit;
  logic                    sent_table;
  logic                    sent_epoch;
  outq_events_t            events_d;

  assign sent_any  = tx.valid && tx.ready;
  assign sent_vc   = tx.vc;
  assign sent_flit = tx.flit;

  always_comb begin
    if (is_start_kind(sent_flit.kind)) begin
      sent_table = !sent_flit.data[FLIT_W-1];
      sent_epoch = sent_flit.data[FLIT_W-2];
    end else begin
      sent_table = send_q[sent_vc].table_addressed;
      sent_epoch = send_q[sent_vc].epoch;
    end
  end

  // Errors found at the input check and in the two queues can meet in one
  // cycle. Each counter takes one per cycle, so the rest wait in a backlog
  // of up to three.
  backlog_t backlog_q;
  backlog_t backlog_d;
  logic     backlog_mismatch;
  logic     corrected_now;
  logic     failed_now;

  always_comb begin
    logic [2:0] corrected_total;
    logic [2:0] failed_total;
    corrected_total = 3'(backlog_q.corrected) + 3'(in.valid && in_single)
        + 3'(stage_corrected[SOURCE_CONTROL]) + 3'(stage_corrected[SOURCE_BULK]);
    failed_total = 3'(backlog_q.failed) + 3'(in.valid && in_fail && !check_q[in_vc].drop)
        + 3'(stage_failed[SOURCE_CONTROL]) + 3'(stage_failed[SOURCE_BULK]);
    corrected_now = (corrected_total != '0);
    failed_now = (failed_total != '0);
    backlog_d.corrected = (corrected_total > 3'd4) ? 2'd3
        : corrected_now ? 2'(corrected_total - 3'd1) : 2'd0;
    backlog_d.failed = (failed_total > 3'd4) ? 2'd3 : failed_now ? 2'(failed_total - 3'd1) : 2'd0;
  end

  hmk_tmr_reg #(
      .WIDTH      ($bits(backlog_t)),
      .RESET_VALUE('0)
  ) u_backlog (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (backlog_d),
      .q       (backlog_q),
      .mismatch(backlog_mismatch)
  );

  // A packet leaves the fabric on an edge port or at management
  always_comb begin
    events_d = '0;
    events_d.ecc_corrected = corrected_now;
    events_d.xbar_error = failed_now;
    events_d.flit_out = sent_any;
    events_d.packet_out = sent_any && is_end_kind(sent_flit.kind);
    events_d.error_end_out = sent_any && (sent_flit.kind == KIND_ERROR);
    events_d.leave = sent_any && is_end_kind(sent_flit.kind) && sent_table &&
        ((PORT == MGMT_PORT) || cfg.cfg.edge_port[PORT]);
    events_d.leave_epoch = events_d.leave && sent_epoch;
    events_d.leave_vc0 = events_d.leave && (sent_vc == VC_W'(VC_CONTROL));
  end

  // Heads dropped at a dead output, counted in DROP_NO_PORT
  logic [1:0] dead_heads_d;
  logic       heads_mismatch;

  always_comb begin
    dead_heads_d = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (source_consumed[s] && source_discard[s] && !source_tag[s].drop
          && is_start_kind(source_flit[s].kind)) begin
        dead_heads_d = dead_heads_d + 2'd1;
      end
    end
  end

  hmk_tmr_reg #(
      .WIDTH      (2),
      .RESET_VALUE('0)
  ) u_dead_heads (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (dead_heads_d),
      .q       (dead_heads),
      .mismatch(heads_mismatch)
  );

  // The pulses are registered, so the counters see them a cycle late and the
  // decoder stays off the output.
  hmk_tmr_reg #(
      .WIDTH      ($bits(outq_events_t)),
      .RESET_VALUE('0)
  ) u_events (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (events_d),
      .q       (events),
      .mismatch(events_mismatch)
  );

  // ===========================================================================
  // Repaired copies
  // ===========================================================================

  assign vote_corrected = check_mismatch || send_mismatch || mirror_mismatch || pulse_mismatch
      || over_mismatch || flag_mismatch || events_mismatch || heads_mismatch
      || backlog_mismatch
      || (|fix_mismatch)
      || (|queue_corrected);

endmodule
