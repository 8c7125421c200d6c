// =============================================================================
// hmk_serializer_model.sv
// Serializer pair with latency, errors, drops and cuts
// =============================================================================

module hmk_serializer_model #(
    parameter int unsigned MAX_LATENCY = 64
) (
    input  logic                clk,
    input  logic                in_valid,
    input  hmk_pkg::link_word_t in_word,
    output logic                out_valid,
    output hmk_pkg::link_word_t out_word
);
  import hmk_pkg::*;
  import hmk_link_bfm_pkg::*;

  // ---------------------------------------------------------------------------
  // Knobs, set by the test
  // ---------------------------------------------------------------------------

  int unsigned latency = 4;
  real         bit_error_rate = 0.0;
  real         drop_rate = 0.0;
  real         insert_rate = 0.0;
  bit          cut = 0;

  // Pin override. While hold is set no word reaches the pins, and while
  // inject is set inject_word is shown on them instead of the line.
  bit          hold = 0;
  bit          inject = 0;
  link_word_t  inject_word = '0;

  // ---------------------------------------------------------------------------
  // Directed faults
  // ---------------------------------------------------------------------------

  typedef struct {
    match_e            match;
    int unsigned       skip;
    logic [7:0]        seq;
    action_e           action;
    logic [LINK_W-1:0] flip;
  } fault_t;

  fault_t            faults                [      $];
  bit                alias_armed = 0;
  logic        [7:0] alias_context;

  // Record of every fault applied, for the test to read
  int unsigned       applied = 0;
  longint            last_fault_cycle = -1;
  logic        [7:0] last_fault_seq;

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  longint            cycle = 0;
  longint            words_in = 0;
  longint            data_words = 0;
  longint            control_words = 0;
  longint            random_errors = 0;
  logic        [7:0] seq_hint = 8'd0;
  word_info_t        info;

  // Resend of the word hit by the last directed fault, for round-trip figures
  longint            resend_cycle = -1;
  bit                watch_resend = 0;

  // Credits carried by first sends of sequenced words, replays left out. The
  // testbench clears stream_known when the sender leaves UP, because a resume
  // after a lost state can reuse the numbers of discarded words.
  longint            credits_put           [NUM_VCS];
  bit                stream_known = 0;
  logic        [7:0] stream_top;

  function automatic bit fault_matches(fault_t fault, word_info_t word);
    case (fault.match)
      MATCH_ANY:         return 1;
      MATCH_DATA:        return word.sequenced;
      MATCH_DATA_CREDIT: return word.sequenced && word.credit_valid;
      MATCH_DATA_SEQ:    return word.sequenced && word.known && word.context_value == fault.seq;
      MATCH_ACK:         return word.word_class == WORD_ACK;
      MATCH_NAK:         return word.word_class == WORD_NAK;
      MATCH_REPLAY:      return word.word_class == WORD_REPLAY;
      MATCH_INIT:        return word.word_class == WORD_INIT;
      MATCH_INIT_ACK:    return word.word_class == WORD_INIT_ACK;
      MATCH_CONTROL:     return word.word_class != WORD_DATA;
      default:           return 0;
    endcase
  endfunction

  task automatic add_fault(match_e match, int unsigned skip, action_e action,
                           logic [LINK_W-1:0] flip = '0, logic [7:0] seq = 8'd0);
    fault_t fault;
    fault.match = match;
    fault.skip = skip;
    fault.action = action;
    fault.flip = flip;
    fault.seq = seq;
    faults.push_back(fault);
  endtask

  function automatic bit chance(real rate);
    if (rate <= 0.0) return 0;
    return real'($urandom()) < rate * 4294967296.0;
  endfunction

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------

  logic       line_valid[MAX_LATENCY];
  link_word_t line_word [MAX_LATENCY];

  initial begin
    for (int v = 0; v < NUM_VCS; v++) credits_put[v] = 0;
    for (int k = 0; k < MAX_LATENCY; k++) begin
      line_valid[k] = 0;
      line_word[k]  = '0;
    end
  end

  assign out_valid = inject || (line_valid[latency-1] && !hold);
  assign out_word  = inject ? inject_word : line_word[latency-1];

  always @(posedge clk) begin
    logic       valid;
    link_word_t word;
    bit         drop;

    cycle <= cycle + 1;
    valid = in_valid;
    word  = in_word;
    drop  = 0;

    // Decode and directed faults
    if (valid) begin
      words_in <= words_in + 1;
      info = decode(word, seq_hint);
      if (info.known && info.word_class != WORD_INIT && info.word_class != WORD_INIT_ACK) begin
        seq_hint = info.sequenced ? info.context_value + 8'd1 : info.context_value;
      end
      if (info.sequenced) data_words <= data_words + 1;
      else control_words <= control_words + 1;

      // First sends only
      if (info.sequenced && info.known && (!stream_known || info.context_value == stream_top + 8'd1))
      begin
        stream_known = 1;
        stream_top   = info.context_value;
        if (info.credit_valid) credits_put[info.credit_vc]++;
      end

      if (watch_resend && info.sequenced && info.known && info.context_value == last_fault_seq
          && cycle != last_fault_cycle) begin
        resend_cycle = cycle;
        watch_resend = 0;
      end

      if (alias_armed && info.sequenced && info.known) begin
        word.crc = word.crc ^ alias_pattern(info.context_value, alias_context);
        alias_armed = 0;
        applied++;
        last_fault_cycle = cycle;
      end else if (faults.size() != 0 && fault_matches(faults[0], info)) begin
        if (faults[0].skip != 0) begin
          faults[0].skip--;
        end else begin
          applied++;
          last_fault_cycle = cycle;
          last_fault_seq = info.context_value;
          watch_resend = info.sequenced;
          resend_cycle = -1;
          case (faults[0].action)
            ACTION_DROP: drop = 1;
            ACTION_FLIP: word = word ^ faults[0].flip;
            ACTION_ALIAS_NEXT: begin
              word.crc = word.crc ^ 8'h01;
              alias_armed = 1;
              alias_context = info.context_value;
            end
            default: ;
          endcase
          void'(faults.pop_front());
        end
      end

      // Random faults
      if (chance(drop_rate)) drop = 1;
      if (chance(bit_error_rate * LINK_W)) begin
        word[$urandom_range(LINK_W-1, 0)] ^= 1'b1;
        random_errors <= random_errors + 1;
      end
    end else if (chance(insert_rate)) begin
      valid = 1;
      word  = {$urandom(), $urandom(), $urandom()};
    end

    if (drop || cut) valid = 0;

    // Shift
    for (int k = MAX_LATENCY - 1; k > 0; k--) begin
      line_valid[k] <= cut ? 1'b0 : line_valid[k-1];
      line_word[k]  <= line_word[k-1];
    end
    line_valid[0] <= valid;
    line_word[0]  <= word;

  end

endmodule
