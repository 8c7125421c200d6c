// =============================================================================
// hmk_inbuf_vc.sv
// Input buffer queue control and staging of one VC
// =============================================================================

module hmk_inbuf_vc #(
    parameter  int unsigned VC      = 0,
    parameter  int unsigned SLOTS   = hmk_pkg::INBUF_SLOTS,
    localparam int unsigned ADDR_W  = $clog2(SLOTS),
    localparam int unsigned COUNT_W = $clog2(SLOTS + 2)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       clear,
    input  logic                                       clear_start,
    input  logic                                       arrive,
    input  hmk_pkg::flit_word_t                        arrive_word,
    input  logic                                       room,
    input  logic                                       slot_ready,
    input  logic                [          ADDR_W-1:0] alloc_slot,
    output logic                                       charge,
    output logic                                       to_ram,
    output logic                                       link_write,
    output logic                                       arrive_end,
    output logic                [                 1:0] arrive_mark_by_pop,
    output logic                [                 2:0] staged,
    output logic                [         COUNT_W-1:0] fetchable,
    output logic                                       front_mark,
    output logic                                       stalled,
    output logic                [          ADDR_W-1:0] fetch_slot,
    output logic                                       fetch_end,
    output logic                                       fetch_mark,
    output logic                [          ADDR_W-1:0] tail_slot,
    output logic                                       tail_end,
    output logic                                       tail_mark,
    input  logic                                       land,
    input  hmk_pkg::flit_word_t                        land_word,
    input  logic                                       land_end,
    input  logic                                       land_mark,
    input  logic                                       land_successor,
    input  logic                [          ADDR_W-1:0] next_slot,
    input  logic                                       next_end,
    input  logic                                       next_mark,
    output logic                [                 1:0] accept_by_pop,
    input  logic                                       pop,
    input  logic                [   hmk_pkg::VC_W-1:0] pop_vc,
    input  logic                                       discard,
    input  logic                [   hmk_pkg::VC_W-1:0] discard_vc,
    output logic                                       front_valid,
    output logic                                       front_next_valid,
    output hmk_pkg::flit_word_t                        front_word,
    output logic                [hmk_pkg::INDEX_W-1:0] front_index,
    output logic                                       front_abort,
    output logic                                       front_empty,
    input  logic                                       truncate,
    input  logic                                       link_down,
    output logic                                       service_request,
    input  logic                                       service_grant,
    output logic                                       flush_request,
    input  logic                                       flush_grant,
    output logic                [         COUNT_W-1:0] held_flits,
    output logic                                       busy,
    output logic                                       forward,
    output logic                                       ecc_corrected,
    output logic                                       head_discard,
    output logic                                       body_error,
    output logic                                       truncation,
    output logic                                       link_close,
    output logic                                       protocol_error,
    output logic                                       credit_violation,
    output logic                                       flit_in,
    output logic                                       packet_in,
    output logic                                       state_mismatch
);

  import hmk_pkg::*;

  // Four stages let a VC that waited with its staging full stream from its
  // first pop. The read issued in the cycle after that pop lands while two
  // flits are still staged, so next_valid stays set throughout.
  localparam int unsigned STAGES = 4;
  localparam int unsigned CHECK_W = FLIT_CHECK_W;
  localparam logic [INDEX_W-1:0] INDEX_MAX = '1;

  // ---------------------------------------------------------------------------
  // Voted state
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    RX_IDLE    = 2'd0,
    RX_OPEN    = 2'd1,
    RX_DROP    = 2'd2,
    RX_FLUSHED = 2'd3
  } rx_state_e;

  typedef struct packed {
    logic [STAGES-1:0]  stage_valid;
    logic [STAGES-1:0]  stage_end;
    logic [STAGES-1:0]  stage_credited;
    logic [ADDR_W-1:0]  fetch_slot;
    logic               fetch_end;
    logic               fetch_mark;
    logic [ADDR_W-1:0]  tail_slot;
    logic               tail_end;
    logic               tail_mark;
    logic [COUNT_W-1:0] fetchable;
    logic [COUNT_W-1:0] held;
    logic [COUNT_W-1:0] ends;
    rx_state_e          rx_state;
    logic               front_mark;
    logic               tag_next;
    logic               draining;
    logic               drain_truncate;
    logic [INDEX_W-1:0] index;
    logic               stalled;
    logic               truncate_pending;
    logic               close_pending;
    logic               close_count;
    logic [COUNT_W-1:0] flush_owed;
    logic               aborting;
    logic               forward;
  } state_t;

  localparam int unsigned STATE_W = $bits(state_t);

  // Next state with the truncation and close events of the cycle
  localparam int unsigned RESULT_W = STATE_W + 2;

  state_t state_q;
  state_t state_d;
  state_t current;

  hmk_tmr_reg #(
      .WIDTH      (STATE_W),
      .RESET_VALUE('0)
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (state_d),
      .q       (state_q),
      .mismatch(state_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Staging words
  // ---------------------------------------------------------------------------

  flit_word_t stage_q[STAGES];
  flit_word_t stage_d[STAGES];
  flit_word_t mark_word;

  // The error end mark carries a zero payload
  hmk_secded_enc #(
      .DATA_W (FLIT_BITS),
      .CHECK_W(CHECK_W)
  ) u_mark_enc (
      .data ({FLIT_W'(0), KIND_ERROR}),
      .check(mark_word.check)
  );

  assign mark_word.flit = '{data: '0, kind: KIND_ERROR};

  always_ff @(posedge clk) begin
    for (int i = 0; i < STAGES; i++) begin
      stage_q[i] <= stage_d[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Staging syndromes
  // ---------------------------------------------------------------------------

  logic       [STAGES-1:0] stage_single;
  // A double error behind the front waits until it reaches the front
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [STAGES-1:0] stage_double;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [       1:0] stage_clean;
  flit_word_t              stage_fixed  [STAGES];

  for (genvar i = 0; i < STAGES; i++) begin : g_syndrome
    logic [CHECK_W-1:0] syndrome;

    hmk_secded_dec #(
        .DATA_W (FLIT_BITS),
        .CHECK_W(CHECK_W)
    ) u_dec (
        .data          (stage_q[i].flit),
        .check         (stage_q[i].check),
        .syndrome      (syndrome),
        .single_error  (stage_single[i]),
        .double_error  (stage_double[i]),
        .data_corrected(stage_fixed[i].flit)
    );

    // A flipped check bit leaves the data alone and is repaired in the check field
    assign stage_fixed[i].check = stage_q[i].check ^ (($countones(
        syndrome
    ) == 1) ? syndrome : CHECK_W'(0));

    // Only the front and the next flit are shown to the switch
    if (i < 2) begin : g_clean
      assign stage_clean[i] = (syndrome == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Cleared view
  // ---------------------------------------------------------------------------

  // A flush or restart acts at the start of the cycle, so an arrival in the
  // same cycle already sees empty lists. A packet whose head has left keeps
  // one error end mark in staging to release its output VC.
  logic head_left;

  assign head_left = (state_q.index != '0);

  // ---------------------------------------------------------------------------
  // Packets removed by a clear
  // ---------------------------------------------------------------------------

  // Every packet in the queue or open at the input is counted once when a
  // clear starts. Packets already counted are left out: one being drained,
  // one whose front is already an error end mark, and one that a link drop
  // is closing.
  logic               rx_open;
  logic               front_is_mark;
  logic               open_closing;
  logic               front_closing;
  logic               head_close;
  logic [  COUNT_W:0] removed_total;
  logic [  COUNT_W:0] removed_known;
  logic [COUNT_W-1:0] removed_packets;

  assign rx_open = (state_q.rx_state == RX_OPEN);
  assign front_is_mark = state_q.stage_valid[0] ? (stage_fixed[0].flit.kind == KIND_ERROR)
      : (state_q.front_mark || ((state_q.fetchable != '0) ? state_q.fetch_mark : state_q.tag_next));
  assign open_closing = state_q.close_pending && rx_open;
  assign front_closing = open_closing && (state_q.ends == '0);
  assign head_close = head_left && !state_q.draining && !front_is_mark && !front_closing;

  assign removed_total = (COUNT_W + 1)'(state_q.ends) + (COUNT_W + 1)'(rx_open);
  assign removed_known = (COUNT_W + 1)'(head_left)
      + (COUNT_W + 1)'(state_q.draining && !head_left)
      + (COUNT_W + 1)'(open_closing && !(head_left && (state_q.ends == '0)));
  assign removed_packets = (removed_total > removed_known)
      ? COUNT_W'(removed_total - removed_known) : '0;

  always_comb begin
    current = state_q;
    if (clear) begin
      current.stage_valid      = STAGES'(head_left);
      current.stage_end        = STAGES'(head_left);
      current.stage_credited   = '0;
      current.fetchable        = '0;
      current.held             = '0;
      current.ends             = COUNT_W'(head_left);
      current.front_mark       = 1'b0;
      current.tag_next         = 1'b0;
      current.draining         = 1'b0;
      current.drain_truncate   = 1'b0;
      current.stalled          = 1'b0;
      current.truncate_pending = 1'b0;
      current.close_count      = state_q.close_count || (clear_start && head_close);
      if (rx_open) begin
        current.rx_state = RX_FLUSHED;
      end
    end
  end

  logic [2:0] stage_count;

  assign stage_count = 3'($countones(current.stage_valid));

  // ---------------------------------------------------------------------------
  // Front
  // ---------------------------------------------------------------------------

  assign front_valid = current.stage_valid[0] && stage_clean[0] && !current.draining && !clear;
  assign front_next_valid = front_valid && current.stage_valid[1] && stage_clean[1];
  assign front_word = stage_q[0];
  assign front_index = current.index;
  assign front_abort = current.aborting;
  assign front_empty = (state_q.stage_valid == '0) && (state_q.fetchable == '0)
      && !state_q.front_mark && !state_q.draining && !land;
  assign forward = current.forward;
  assign held_flits = current.held;
  assign flush_request = (current.flush_owed != '0);
  assign busy             = (current.held != '0) || (current.ends != '0) || head_left
      || (current.rx_state == RX_OPEN) || current.stage_valid[0];

  // ---------------------------------------------------------------------------
  // Arrival
  // ---------------------------------------------------------------------------

  logic  arrive_start;
  logic  arrive_continue;
  logic  arrive_finish;
  logic  cut_before;
  logic  want_store;
  logic  cut;
  logic  place_ok;
  logic  bypass_ok;
  logic  bypass;
  logic  store;

  kind_e arrive_kind;

  assign arrive_kind = arrive_word.flit.kind;
  assign arrive_start = (arrive_kind == KIND_HEAD) || (arrive_kind == KIND_SINGLE);
  assign arrive_continue = (arrive_kind == KIND_BODY);
  assign arrive_finish = (arrive_kind == KIND_TAIL) || (arrive_kind == KIND_ERROR);
  assign arrive_end = arrive_finish || (arrive_kind == KIND_SINGLE);

  // Staging takes an arrival only when every older flit of the VC is
  // already there and a stage is free without counting this cycle's pop.
  assign cut_before = arrive && (current.rx_state == RX_OPEN) && arrive_start;
  assign bypass_ok  = (stage_count < 3'(STAGES)) && (current.fetchable == '0) && !current.front_mark
      && !land && !cut_before;
  assign place_ok = bypass_ok || slot_ready;

  always_comb begin
    want_store     = 1'b0;
    cut            = 1'b0;
    protocol_error = 1'b0;
    if (arrive) begin
      unique case (current.rx_state)
        RX_OPEN: begin
          if (arrive_start) begin
            protocol_error = 1'b1;
            cut            = 1'b1;
            want_store     = 1'b1;
          end else if (arrive_continue || arrive_finish) begin
            want_store = 1'b1;
            cut        = !(room && place_ok);
          end else begin
            protocol_error = 1'b1;
          end
        end
        // The sender may never finish a packet cut by a clear, so a new
        // head is no framing error there.
        RX_DROP, RX_FLUSHED: begin
          if (arrive_start) begin
            protocol_error = (current.rx_state == RX_DROP);
            want_store     = 1'b1;
          end else if (!(arrive_continue || arrive_finish)) begin
            protocol_error = 1'b1;
          end
        end
        default: begin
          if (arrive_start) begin
            want_store = 1'b1;
          end else begin
            protocol_error = 1'b1;
          end
        end
      endcase
    end
  end

  assign store            = want_store && room && place_ok;
  assign bypass           = store && bypass_ok;
  assign to_ram           = store && !bypass_ok;
  assign link_write       = to_ram && (current.fetchable != '0);
  assign charge           = arrive && room && (place_ok || !want_store);
  assign credit_violation = arrive && !(room && (place_ok || !want_store));
  assign flit_in          = charge;
  assign packet_in        = store && arrive_start;

  // ---------------------------------------------------------------------------
  // Services
  // ---------------------------------------------------------------------------

  // One service per cycle across the port keeps every event count exact
  logic              repair_front;
  logic [STAGES-1:1] repair_behind;
  logic [STAGES-1:1] repair_pick;
  logic              do_repair;
  logic              repair_double;
  logic              truncate_ready;
  logic              behind_is_mark;

  assign repair_front = current.stage_valid[0] && (stage_single[0] || stage_double[0])
      && !current.draining;
  // Behind the front, the stage nearest the front is repaired first
  assign repair_behind = current.stage_valid[STAGES-1:1] & stage_single[STAGES-1:1];
  assign repair_pick = repair_behind & ~(repair_behind - 1'b1);

  // A timeout waits while an earlier removal drains the VC
  assign truncate_ready = current.truncate_pending && !current.draining;

  assign service_request = !clear && (repair_front || (repair_behind != '0) || truncate_ready
      || current.close_pending || current.close_count);

  assign do_repair = service_grant && (repair_front || (repair_behind != '0));
  assign repair_double = do_repair && repair_front && stage_double[0];

  // A cut packet keeps its error end mark at the front until the output takes
  // it, and the timer can expire again while the mark waits. The packet is
  // then closed and counted already, so that expiry is ignored.
  assign behind_is_mark = current.stage_valid[1] ? (stage_fixed[1].flit.kind == KIND_ERROR)
      : (current.front_mark || ((current.fetchable != '0) ? current.fetch_mark : current.tag_next));

  assign ecc_corrected = do_repair && !(repair_front && stage_double[0]);
  assign head_discard = repair_double && !head_left;
  assign body_error = repair_double && head_left;

  // ---------------------------------------------------------------------------
  // Removal and landing
  // ---------------------------------------------------------------------------

  logic drain_remove;
  logic convert;
  logic mark_landing;
  logic open_front;
  logic end_arriving;

  assign convert      = current.draining && current.drain_truncate && current.stage_valid[0]
      && current.stage_end[0];
  assign drain_remove = current.draining && current.stage_valid[0] && !convert;

  // A RAM flit tagged with a preceding error end mark lands as the mark
  // only. The flit itself stays in RAM and is read again.
  assign mark_landing = land && land_mark;

  // The front packet is still arriving when no end flit is queued. An end
  // flit of the same packet stored in this cycle closes it instead.
  assign end_arriving = store && arrive_end && !cut_before;
  assign open_front   = (current.rx_state == RX_OPEN) && (current.ends == '0) && !end_arriving
      && !cut;

  // ---------------------------------------------------------------------------
  // Next state with and without a pop
  // ---------------------------------------------------------------------------

  // The pop and the discard arrive late in the cycle. The next state is
  // therefore built for each of their values from registers and the early
  // inputs, and the two strobes only select it in the last mux level.
  for (genvar p = 0; p < 2; p++) begin : g_pop
    localparam bit POPPED = (p == 1);

    logic                     remove;
    logic       [        2:0] room_count;
    logic                     removed_end;
    logic                     removed_credited;
    logic                     room_free;
    logic                     accept;
    logic                     mark_land_place;
    logic                     mark_place;
    logic                     insert;
    logic                     insert_end;
    logic                     insert_credited;
    flit_word_t               insert_word;
    flit_word_t               work_word        [STAGES];
    logic       [ STAGES-1:0] work_valid;
    logic       [ STAGES-1:0] work_end;
    logic       [ STAGES-1:0] work_credited;
    logic       [ STAGES-1:0] insert_at;
    logic       [COUNT_W-1:0] fetch_after;
    logic                     arrive_mark;
    logic                     front_ended;
    logic                     popped_head;
    logic                     front_closed;

    // Staging update
    assign remove = (POPPED && current.stage_valid[0]) || drain_remove;
    assign room_count = stage_count - 3'(remove);

    assign removed_end = remove && current.stage_end[0];
    assign removed_credited = remove && current.stage_credited[0];

    assign room_free = (room_count < 3'(STAGES));
    assign accept = land && !land_mark && room_free;
    assign mark_land_place = mark_landing && room_free;
    assign mark_place = current.front_mark && !land && room_free;
    assign insert = accept || mark_place || mark_land_place || bypass;

    always_comb begin
      if (accept) begin
        insert_word     = land_word;
        insert_end      = land_end;
        insert_credited = 1'b1;
      end else if (mark_place || mark_land_place) begin
        insert_word     = mark_word;
        insert_end      = 1'b1;
        insert_credited = 1'b0;
      end else begin
        insert_word     = arrive_word;
        insert_end      = arrive_end;
        insert_credited = 1'b1;
      end
    end

    always_comb begin
      for (int i = 0; i < STAGES; i++) begin
        work_word[i] = stage_q[i];
      end
      work_valid    = current.stage_valid;
      work_end      = current.stage_end;
      work_credited = current.stage_credited;

      // Flushed front
      if (clear && head_left) begin
        work_word[0] = mark_word;
      end

      // In-place repair
      if (do_repair && repair_front && !stage_double[0]) begin
        work_word[0] = stage_fixed[0];
      end
      for (int i = 1; i < STAGES; i++) begin
        if (do_repair && !repair_front && repair_pick[i]) begin
          work_word[i] = stage_fixed[i];
        end
      end

      // Truncated packet ends here
      if (convert) begin
        work_word[0] = mark_word;
      end

      // Shift
      if (remove) begin
        for (int i = 0; i < STAGES - 1; i++) begin
          work_word[i]     = work_word[i+1];
          work_valid[i]    = work_valid[i+1];
          work_end[i]      = work_end[i+1];
          work_credited[i] = work_credited[i+1];
        end
        work_valid[STAGES-1]    = 1'b0;
        work_end[STAGES-1]      = 1'b0;
        work_credited[STAGES-1] = 1'b0;
      end

      // Insert behind the last valid stage
      insert_at = ~work_valid & {work_valid[STAGES-2:0], 1'b1};
      for (int i = 0; i < STAGES; i++) begin
        if (insert && insert_at[i]) begin
          work_word[i]     = insert_word;
          work_valid[i]    = 1'b1;
          work_end[i]      = insert_end;
          work_credited[i] = insert_credited;
        end
      end
    end

    assign fetch_after  = current.fetchable - COUNT_W'(accept);
    assign arrive_mark  = current.tag_next || (cut_before && (fetch_after != '0));

    // A pop in the same cycle decides whether the head has left
    assign front_ended  = POPPED && current.stage_end[0];
    assign popped_head  = POPPED && !current.stage_end[0];
    assign front_closed = POPPED ? behind_is_mark : front_is_mark;

    for (genvar d = 0; d < 2; d++) begin : g_discard
      localparam bit DISCARDED = (d == 1);

      logic   do_truncate;
      logic   do_close;
      logic   drain_start;
      logic   drain_start_truncate;
      logic   drain_start_abort;
      logic   truncated;
      logic   close_cut;
      logic   drain_mark;
      logic   mark_create;
      logic   mark_at_front;
      logic   mark_on_next;
      state_t state_next;

      // Drain decision
      assign do_truncate = service_grant && !do_repair && truncate_ready && !DISCARDED;
      assign do_close    = service_grant && !do_repair && !do_truncate
          && (current.close_pending || current.close_count);

      always_comb begin
        drain_start          = 1'b0;
        drain_start_truncate = 1'b0;
        drain_start_abort    = 1'b0;
        truncated            = 1'b0;
        if (repair_double) begin
          drain_start          = 1'b1;
          drain_start_truncate = head_left;
          drain_start_abort    = !head_left;
        end else if (DISCARDED && current.stage_valid[0] && !current.draining && !head_left) begin
          drain_start = 1'b1;
        end else if (do_truncate && !front_ended && !front_closed) begin
          if (head_left || popped_head) begin
            drain_start          = 1'b1;
            drain_start_truncate = 1'b1;
            truncated            = 1'b1;
          end else if (current.stage_valid[0] || (current.fetchable != '0)
              || current.front_mark) begin
            drain_start       = 1'b1;
            drain_start_abort = 1'b1;
            truncated         = 1'b1;
          end
        end
      end

      // A new mark follows everything stored so far. It waits at the front
      // when no flit of the VC is left in RAM, and otherwise rides on the
      // link word of the next flit stored.
      assign close_cut = do_close && current.close_pending && (current.rx_state == RX_OPEN);
      assign drain_mark = drain_start && (current.ends == '0) && !end_arriving && !cut;
      assign mark_create = cut || drain_mark || close_cut;
      assign mark_at_front = mark_create && (fetch_after == '0) && !(to_ram && !cut_before);
      assign mark_on_next = mark_create && !mark_at_front && !(cut_before && to_ram);

      always_comb begin
        state_next.stage_valid = work_valid;
        state_next.stage_end = work_end;
        state_next.stage_credited = work_credited;
        state_next.rx_state = current.rx_state;
        state_next.fetch_slot = current.fetch_slot;
        state_next.fetch_end = current.fetch_end;
        state_next.tail_slot = current.tail_slot;
        state_next.tail_end = current.tail_end;
        state_next.fetchable = current.fetchable + COUNT_W'(to_ram) - COUNT_W'(accept);
        state_next.held = current.held + COUNT_W'(store) - COUNT_W'(removed_credited);
        state_next.ends = current.ends + COUNT_W'(store && arrive_end) + COUNT_W'(mark_create)
            - COUNT_W'(removed_end);
        state_next.fetch_mark = current.fetch_mark;
        state_next.tail_mark = current.tail_mark;
        state_next.front_mark = current.front_mark;
        state_next.tag_next = current.tag_next;
        state_next.draining = current.draining;
        state_next.drain_truncate = current.drain_truncate;
        state_next.index = current.index;
        state_next.stalled = current.stalled;
        state_next.truncate_pending = current.truncate_pending;
        state_next.close_pending = current.close_pending;
        state_next.close_count = current.close_count;
        state_next.flush_owed = current.flush_owed - COUNT_W'(flush_grant)
            + (clear_start ? removed_packets : '0);
        state_next.aborting = drain_start_abort || (clear && !head_left
            && (state_q.stage_valid[0] || (state_q.fetchable != '0) || state_q.front_mark));
        state_next.forward = remove;

        // Arrival state
        if (arrive && !want_store && !protocol_error && arrive_finish) begin
          state_next.rx_state = RX_IDLE;
        end
        if (want_store) begin
          if (arrive_kind == KIND_HEAD) begin
            state_next.rx_state = store ? RX_OPEN : RX_DROP;
          end else if (arrive_end) begin
            state_next.rx_state = RX_IDLE;
          end else if (!store) begin
            state_next.rx_state = RX_DROP;
          end
        end
        if (close_cut) begin
          state_next.rx_state = RX_IDLE;
        end
        if (drain_start && open_front) begin
          state_next.rx_state = RX_DROP;
        end

        // Fetch pointer follows the list
        if (accept) begin
          if (land_successor) begin
            state_next.fetch_slot = next_slot;
            state_next.fetch_end  = next_end;
            state_next.fetch_mark = next_mark;
          end else if (current.fetchable >= COUNT_W'(2)) begin
            state_next.fetch_slot = current.tail_slot;
            state_next.fetch_end  = current.tail_end;
            state_next.fetch_mark = current.tail_mark;
          end else begin
            state_next.fetch_slot = alloc_slot;
            state_next.fetch_end  = arrive_end;
            state_next.fetch_mark = arrive_mark;
          end
        end else if (current.fetchable == '0) begin
          state_next.fetch_slot = alloc_slot;
          state_next.fetch_end  = arrive_end;
          state_next.fetch_mark = arrive_mark;
        end else if (mark_land_place) begin
          state_next.fetch_mark = 1'b0;
        end
        if (to_ram) begin
          state_next.tail_slot = alloc_slot;
          state_next.tail_end  = arrive_end;
          state_next.tail_mark = arrive_mark;
        end

        // Error end marks not yet in staging
        if (mark_place) begin
          state_next.front_mark = 1'b0;
        end
        if (to_ram) begin
          state_next.tag_next = 1'b0;
        end else if (current.tag_next && (fetch_after == '0)) begin
          state_next.tag_next   = 1'b0;
          state_next.front_mark = 1'b1;
        end
        if (mark_at_front) begin
          state_next.front_mark = 1'b1;
        end
        if (mark_on_next) begin
          state_next.tag_next = 1'b1;
        end

        // Drain
        if (drain_start) begin
          state_next.draining       = 1'b1;
          state_next.drain_truncate = drain_start_truncate;
        end else if (convert || (drain_remove && current.stage_end[0])) begin
          state_next.draining = 1'b0;
        end

        // Position of the front flit in its packet
        if (remove) begin
          if (current.stage_end[0]) begin
            state_next.index = '0;
          end else if (current.index != INDEX_MAX && !drain_remove) begin
            state_next.index = current.index + 1'b1;
          end
        end

        // A rejected landing stops speculative reads until the front moves
        if (land && !accept && !mark_land_place) begin
          state_next.stalled = 1'b1;
        end else if (remove) begin
          state_next.stalled = 1'b0;
        end

        // Service requests
        if (truncate && !clear) begin
          state_next.truncate_pending = 1'b1;
        end else if (do_truncate) begin
          state_next.truncate_pending = 1'b0;
        end
        if (do_close && current.close_pending) begin
          state_next.close_pending = 1'b0;
        end else if (do_close) begin
          state_next.close_count = 1'b0;
        end
        if (link_down && (current.rx_state == RX_OPEN)) begin
          state_next.close_pending = 1'b1;
        end
      end
    end

    logic [RESULT_W-1:0] result;

    hmk_inbuf_select #(
        .WIDTH(RESULT_W)
    ) u_discard_select (
        .strobe   (discard),
        .strobe_vc(discard_vc),
        .vc       (VC_W'(VC)),
        .when_low ({g_discard[0].state_next, g_discard[0].truncated, g_discard[0].do_close}),
        .when_high({g_discard[1].state_next, g_discard[1].truncated, g_discard[1].do_close}),
        .out      (result)
    );
  end

  // ---------------------------------------------------------------------------
  // Fetch status
  // ---------------------------------------------------------------------------

  // Read selection is blocked during a clear, so it takes registered state
  assign staged     = 3'($countones(state_q.stage_valid));
  assign fetchable  = state_q.fetchable;
  assign front_mark = state_q.front_mark;
  assign stalled    = state_q.stalled;
  assign fetch_slot = current.fetch_slot;
  assign fetch_end  = current.fetch_end;
  assign fetch_mark = current.fetch_mark;
  assign tail_slot  = current.tail_slot;
  assign tail_end   = current.tail_end;
  assign tail_mark  = current.tail_mark;

  // ---------------------------------------------------------------------------
  // Pop and discard select
  // ---------------------------------------------------------------------------

  for (genvar i = 0; i < STAGES; i++) begin : g_stage_select
    hmk_inbuf_select #(
        .WIDTH($bits(flit_word_t))
    ) u_select (
        .strobe   (pop),
        .strobe_vc(pop_vc),
        .vc       (VC_W'(VC)),
        .when_low (g_pop[0].work_word[i]),
        .when_high(g_pop[1].work_word[i]),
        .out      (stage_d[i])
    );
  end

  hmk_inbuf_select #(
      .WIDTH(RESULT_W)
  ) u_result_select (
      .strobe   (pop),
      .strobe_vc(pop_vc),
      .vc       (VC_W'(VC)),
      .when_low (g_pop[0].result),
      .when_high(g_pop[1].result),
      .out      ({state_d, truncation, link_close})
  );

  // Neither depends on the discard. The buffer selects them by the pop
  // itself, because the RAM write and the read squash need them.
  assign accept_by_pop      = {g_pop[1].accept, g_pop[0].accept};
  assign arrive_mark_by_pop = {g_pop[1].arrive_mark, g_pop[0].arrive_mark};

endmodule
